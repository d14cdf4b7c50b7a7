// =============================================================================
// nnq_sup_metrics.sv : tap energy sums, walk moments and reversal point
// =============================================================================

module nnq_sup_metrics
  import nnq_pkg::*;
#(
    localparam int unsigned EnergyW     = 2 * NNQ_TAP_W,
    localparam int unsigned TapSumW     = EnergyW + $clog2(NNQ_FILTERS),
    localparam int unsigned NormW       = TapSumW + $clog2(NNQ_NUM_TAPS),
    localparam int unsigned BandW       = NNQ_TAP_W + 2,
    localparam int unsigned BandEnergyW = 2 * BandW,
    localparam int unsigned BandSumW    = 2 * BandW + $clog2(NNQ_FILTERS),
    localparam int unsigned WalkNormW   = BandSumW + $clog2(NNQ_NUM_TAPS),
    localparam int unsigned MomentW     = WalkNormW + 4
) (
    input logic clk,

    input logic [NNQ_NUM_TAPS-1:0][NNQ_FILTERS-1:0][    EnergyW-1:0] energy_i,
    input logic [NNQ_NUM_TAPS-1:0][NNQ_FILTERS-1:0][BandEnergyW-1:0] band_energy_i,

    output logic [    NormW-1:0] norm_o,
    output logic [WalkNormW-1:0] walk_norm_o,
    output logic [  MomentW-1:0] moment_o,
    output logic [  MomentW-1:0] moment_abs_o,
    output logic [NNQ_REV_W-1:0] rebuild_r_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned XEnergyW = 2 * BandW + 1;
  localparam int unsigned XNormW = XEnergyW + $clog2(NNQ_NUM_TAPS);
  localparam int unsigned XMomentW = XNormW + 4;
  localparam int unsigned WeightW = 5;
  localparam int unsigned TestW = XMomentW + 3;
  localparam int unsigned RevCount = 4;
  localparam int unsigned RevFirst = 12;
  localparam int unsigned RevFactorW = 6;
  localparam int unsigned RevEmpty = 14;

  // ---------------------------------------------------------------------------
  // Energies of each tap
  // ---------------------------------------------------------------------------

  // Tap energy of all filters
  logic [NNQ_NUM_TAPS-1:0][TapSumW-1:0] tap_energy;

  for (genvar k = 0; k < NNQ_NUM_TAPS; k++) begin : g_tap
    nnq_sup_tree #(
        .N     (NNQ_FILTERS),
        .IN_W  (EnergyW),
        .OUT_W (TapSumW),
        .SIGNED(1'b0)
    ) u_filter_tree (
        .clk  (clk),
        .in_i (energy_i[k]),
        .sum_o(tap_energy[k])
    );
  end

  logic [NNQ_NUM_TAPS-1:0][TapSumW-1:0] energy_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      energy_q[k] <= tap_energy[k];
    end
  end

  // X filter energies
  logic [NNQ_NUM_TAPS-1:0][XEnergyW-1:0] x_energy;

  for (genvar k = 0; k < NNQ_NUM_TAPS; k++) begin : g_x_tap
    logic [1:0][BandEnergyW-1:0] x_pair;

    assign x_pair = {band_energy_i[k][NNQ_W_XY], band_energy_i[k][NNQ_W_XX]};

    // One level short of the four-filter tree, so one register aligns it
    logic [XEnergyW-1:0] x_sum;

    nnq_sup_tree #(
        .N     (2),
        .IN_W  (BandEnergyW),
        .OUT_W (XEnergyW),
        .SIGNED(1'b0)
    ) u_x_tree (
        .clk  (clk),
        .in_i (x_pair),
        .sum_o(x_sum)
    );

    always_ff @(posedge clk) begin
      x_energy[k] <= x_sum;
    end
  end

  // X moment SX1
  logic [NNQ_NUM_TAPS-1:0][  XEnergyW-1:0] x_energy_q;
  logic [NNQ_NUM_TAPS-1:0][XEnergyW+4-1:0] x_moment;

  always_ff @(posedge clk) begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      x_energy_q[k] <= x_energy[k];
      x_moment[k]   <= (XEnergyW + 4)'(x_energy[k] * 4'(k));
    end
  end

  // Walk energies and moment S1
  logic [NNQ_NUM_TAPS-1:0][        BandSumW-1:0] band_tap;
  logic [NNQ_NUM_TAPS-1:0][        BandSumW-1:0] band_tap_q;
  logic [NNQ_NUM_TAPS-1:0][BandSumW+WeightW-1:0] band_moment;

  for (genvar k = 0; k < NNQ_NUM_TAPS; k++) begin : g_band_tap
    nnq_sup_tree #(
        .N     (NNQ_FILTERS),
        .IN_W  (BandEnergyW),
        .OUT_W (BandSumW),
        .SIGNED(1'b0)
    ) u_band_tree (
        .clk  (clk),
        .in_i (band_energy_i[k]),
        .sum_o(band_tap[k])
    );
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      band_tap_q[k] <= band_tap[k];
      band_moment[k] <= (BandSumW + WeightW)'($signed(
          {1'b0, band_tap[k]}
      ) * $signed(
          WeightW'(k - int'(NNQ_CENTER_TAP))
      ));
    end
  end

  // ---------------------------------------------------------------------------
  // Sums over the taps
  // ---------------------------------------------------------------------------

  logic [  XNormW-1:0] x_norm;
  logic [XMomentW-1:0] x_moment_sum;

  nnq_sup_tree #(
      .N     (NNQ_NUM_TAPS),
      .IN_W  (TapSumW),
      .OUT_W (NormW),
      .SIGNED(1'b0)
  ) u_norm_tree (
      .clk  (clk),
      .in_i (energy_q),
      .sum_o(norm_o)
  );

  nnq_sup_tree #(
      .N     (NNQ_NUM_TAPS),
      .IN_W  (BandSumW),
      .OUT_W (WalkNormW),
      .SIGNED(1'b0)
  ) u_walk_norm_tree (
      .clk  (clk),
      .in_i (band_tap_q),
      .sum_o(walk_norm_o)
  );

  nnq_sup_tree #(
      .N     (NNQ_NUM_TAPS),
      .IN_W  (BandSumW + WeightW),
      .OUT_W (MomentW),
      .SIGNED(1'b1)
  ) u_moment_tree (
      .clk  (clk),
      .in_i (band_moment),
      .sum_o(moment_o)
  );

  nnq_sup_tree #(
      .N     (NNQ_NUM_TAPS),
      .IN_W  (XEnergyW),
      .OUT_W (XNormW),
      .SIGNED(1'b0)
  ) u_x_norm_tree (
      .clk  (clk),
      .in_i (x_energy_q),
      .sum_o(x_norm)
  );

  nnq_sup_tree #(
      .N     (NNQ_NUM_TAPS),
      .IN_W  (XEnergyW + 4),
      .OUT_W (XMomentW),
      .SIGNED(1'b0)
  ) u_x_moment_tree (
      .clk  (clk),
      .in_i (x_moment),
      .sum_o(x_moment_sum)
  );

  always_ff @(posedge clk) begin
    moment_abs_o <= moment_o[MomentW-1] ? MomentW'(-moment_o) : moment_o;
  end

  // ---------------------------------------------------------------------------
  // Reversal point of a rebuild
  // ---------------------------------------------------------------------------

  // r is 12 plus the count of bounds (2 r' + 1) SX0, r' = 12 to 15, that 4 SX1 reaches
  logic [RevCount-1:0][TestW-1:0] rev_bound_q;
  logic [   TestW-1:0]            x_moment4_q;
  logic                           x_empty_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < RevCount; i++) begin
      rev_bound_q[i] <= TestW'(x_norm) * TestW'(RevFactorW'(2 * (RevFirst + i) + 1));
    end
    x_moment4_q <= TestW'(x_moment_sum) << 2;
    x_empty_q   <= (x_norm == '0);
  end

  logic [RevCount-1:0] rev_reached_q;
  logic                x_empty_q2;

  always_ff @(posedge clk) begin
    for (int i = 0; i < RevCount; i++) begin
      rev_reached_q[i] <= (x_moment4_q >= rev_bound_q[i]);
    end
    x_empty_q2 <= x_empty_q;
  end

  always_ff @(posedge clk) begin
    if (x_empty_q2) begin
      rebuild_r_o <= NNQ_REV_W'(RevEmpty);
    end else begin
      rebuild_r_o <= NNQ_REV_W'(RevFirst) + NNQ_REV_W'($countones(rev_reached_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // S0 and S1 of every filter at full scale must not wrap
  localparam longint unsigned BandMax = longint'(4) << (NNQ_TAP_W - 1);
  localparam longint unsigned WalkNormMax = longint'(2 * NNQ_FILTERS * NNQ_NUM_TAPS) * BandMax * BandMax;
  localparam longint unsigned MomentMax = longint'(NNQ_CENTER_TAP) * WalkNormMax;

  initial begin
    assert (WalkNormMax < (longint'(1) << WalkNormW) && MomentMax < (longint'(1) << (MomentW - 1)))
    else $fatal(1, "walk sums of %0d and %0d bits can wrap", WalkNormW, MomentW);
  end
`endif

endmodule
