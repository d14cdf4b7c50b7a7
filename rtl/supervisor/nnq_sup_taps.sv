// =============================================================================
// nnq_sup_taps.sv : tap bank copy, DC gains, norm and centroid
// =============================================================================

module nnq_sup_taps
  import nnq_pkg::*;
#(
    localparam int unsigned GainW   = NNQ_TAP_W + $clog2(NNQ_NUM_TAPS),
    localparam int unsigned EnergyW = 2 * NNQ_TAP_W,
    localparam int unsigned TapSumW = EnergyW + $clog2(NNQ_FILTERS),
    localparam int unsigned NormW   = TapSumW + $clog2(NNQ_NUM_TAPS),
    localparam int unsigned MomentW = NormW + 4
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic         close_i,
    // verilator lint_off UNUSEDSIGNAL
    // The sample phase plays no part in the metrics
    input nnq_tap_set_t tap_bank_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic [NNQ_FILTERS-1:0][GainW-1:0] gain_re_o,
    output logic [NNQ_FILTERS-1:0][GainW-1:0] gain_im_o,
    output logic [      NormW-1:0]            norm_o,
    output logic [    MomentW-1:0]            moment_o,
    output logic [    MomentW-1:0]            moment_abs_o,
    output logic [  NNQ_REV_W-1:0]            rebuild_r_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned SquareW = 2 * NNQ_TAP_W - 1;
  localparam int unsigned XEnergyW = EnergyW + 1;
  localparam int unsigned XNormW = XEnergyW + $clog2(NNQ_NUM_TAPS);
  localparam int unsigned XMomentW = XNormW + 4;
  localparam int unsigned WeightW = 5;
  localparam int unsigned TestW = XMomentW + 3;
  localparam int unsigned RevCount = 4;
  localparam int unsigned RevFirst = 12;
  localparam int unsigned RevEmpty = 14;

  typedef logic signed [NNQ_TAP_W-1:0] tap_comp_t;

  // ---------------------------------------------------------------------------
  // Bank copy at the window close
  // ---------------------------------------------------------------------------

  nnq_tap_bank_t bank_q;

  always_ff @(posedge clk) begin
    if (close_i) begin
      bank_q <= tap_bank_i.taps;
    end
  end

  // ---------------------------------------------------------------------------
  // DC gains H_f
  // ---------------------------------------------------------------------------

  for (genvar f = 0; f < NNQ_FILTERS; f++) begin : g_gain
    logic [NNQ_NUM_TAPS-1:0][NNQ_TAP_W-1:0] tap_re;
    logic [NNQ_NUM_TAPS-1:0][NNQ_TAP_W-1:0] tap_im;

    always_comb begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        tap_re[k] = bank_q[f][k].re;
        tap_im[k] = bank_q[f][k].im;
      end
    end

    nnq_sup_tree #(
        .N     (NNQ_NUM_TAPS),
        .IN_W  (NNQ_TAP_W),
        .OUT_W (GainW),
        .SIGNED(1'b1)
    ) u_re_tree (
        .clk  (clk),
        .in_i (tap_re),
        .sum_o(gain_re_o[f])
    );

    nnq_sup_tree #(
        .N     (NNQ_NUM_TAPS),
        .IN_W  (NNQ_TAP_W),
        .OUT_W (GainW),
        .SIGNED(1'b1)
    ) u_im_tree (
        .clk  (clk),
        .in_i (tap_im),
        .sum_o(gain_im_o[f])
    );
  end

  // ---------------------------------------------------------------------------
  // Tap energies
  // ---------------------------------------------------------------------------

  logic [     SquareW-1:0]                               re_sq  [NNQ_FILTERS][NNQ_NUM_TAPS];
  logic [     SquareW-1:0]                               im_sq  [NNQ_FILTERS][NNQ_NUM_TAPS];
  logic [NNQ_NUM_TAPS-1:0][NNQ_FILTERS-1:0][EnergyW-1:0] energy;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        re_sq[f][k] <= SquareW'(tap_comp_t'(bank_q[f][k].re) * tap_comp_t'(bank_q[f][k].re));
        im_sq[f][k] <= SquareW'(tap_comp_t'(bank_q[f][k].im) * tap_comp_t'(bank_q[f][k].im));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        energy[k][f] <= EnergyW'(re_sq[f][k]) + EnergyW'(im_sq[f][k]);
      end
    end
  end

  // E_k over the four filters and the X filters' share of it
  logic [NNQ_NUM_TAPS-1:0][ TapSumW-1:0] tap_energy;
  logic [NNQ_NUM_TAPS-1:0][XEnergyW-1:0] x_energy;

  for (genvar k = 0; k < NNQ_NUM_TAPS; k++) begin : g_tap
    logic [1:0][EnergyW-1:0] x_pair;

    assign x_pair = {energy[k][NNQ_W_XY], energy[k][NNQ_W_XX]};

    nnq_sup_tree #(
        .N     (NNQ_FILTERS),
        .IN_W  (EnergyW),
        .OUT_W (TapSumW),
        .SIGNED(1'b0)
    ) u_filter_tree (
        .clk  (clk),
        .in_i (energy[k]),
        .sum_o(tap_energy[k])
    );

    // One level short of the four-filter tree, so one register aligns it
    logic [XEnergyW-1:0] x_sum;

    nnq_sup_tree #(
        .N     (2),
        .IN_W  (EnergyW),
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

  // ---------------------------------------------------------------------------
  // Weighted energies
  // ---------------------------------------------------------------------------

  // S1 weighs E_k by k - 7, SX1 weighs the X share by k
  logic [NNQ_NUM_TAPS-1:0][        TapSumW-1:0] energy_q;
  logic [NNQ_NUM_TAPS-1:0][TapSumW+WeightW-1:0] energy_moment;
  logic [NNQ_NUM_TAPS-1:0][       XEnergyW-1:0] x_energy_q;
  logic [NNQ_NUM_TAPS-1:0][     XEnergyW+4-1:0] x_moment;

  always_ff @(posedge clk) begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      energy_q[k] <= tap_energy[k];
      energy_moment[k] <= (TapSumW + WeightW)'($signed(
          {1'b0, tap_energy[k]}
      ) * $signed(
          WeightW'(k - int'(NNQ_CENTER_TAP))
      ));
      x_energy_q[k] <= x_energy[k];
      x_moment[k] <= (XEnergyW + 4)'(x_energy[k] * 4'(k));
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
      .IN_W  (TapSumW + WeightW),
      .OUT_W (MomentW),
      .SIGNED(1'b1)
  ) u_moment_tree (
      .clk  (clk),
      .in_i (energy_moment),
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

  // r counts the odd multiples (2 r' + 1) SX0, r' = 12 to 15, that 4 SX1 reaches
  logic [RevCount-1:0][TestW-1:0] rev_bound_q;
  logic [   TestW-1:0]            x_moment4_q;
  logic                           x_empty_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < RevCount; i++) begin
      rev_bound_q[i] <= TestW'(x_norm) * TestW'(2 * (RevFirst + i) + 1);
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
  logic close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= 1'b0;
    end else begin
      close_q <= close_i;
    end
  end

  // The copy must hold for the whole evaluation, which ends before the next close
  a_copy_held :
  assert property (@(posedge clk) disable iff (!rst_n) close_q |-> !close_i);
`endif

endmodule
