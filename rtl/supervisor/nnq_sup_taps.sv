// =============================================================================
// nnq_sup_taps.sv : tap bank copy, DC gains, norm and centroid
// =============================================================================

module nnq_sup_taps
  import nnq_pkg::*;
#(
    localparam int unsigned GainW     = NNQ_TAP_W + $clog2(NNQ_NUM_TAPS),
    localparam int unsigned EnergyW   = 2 * NNQ_TAP_W,
    localparam int unsigned TapSumW   = EnergyW + $clog2(NNQ_FILTERS),
    localparam int unsigned NormW     = TapSumW + $clog2(NNQ_NUM_TAPS),
    localparam int unsigned BandW     = NNQ_TAP_W + 2,
    localparam int unsigned BandSumW  = 2 * BandW + $clog2(NNQ_FILTERS),
    localparam int unsigned WalkNormW = BandSumW + $clog2(NNQ_NUM_TAPS),
    localparam int unsigned MomentW   = WalkNormW + 4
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
    output logic [  WalkNormW-1:0]            walk_norm_o,
    output logic [    MomentW-1:0]            moment_o,
    output logic [    MomentW-1:0]            moment_abs_o,
    output logic [  NNQ_REV_W-1:0]            rebuild_r_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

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

  logic [ NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][NNQ_TAP_W-1:0] tap_re;
  logic [ NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][NNQ_TAP_W-1:0] tap_im;
  logic [NNQ_NUM_TAPS-1:0][ NNQ_FILTERS-1:0][  EnergyW-1:0] energy;

  always_comb begin
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        tap_re[f][k] = bank_q[f][k].re;
        tap_im[f][k] = bank_q[f][k].im;
      end
    end
  end

  nnq_sup_energy #(
      .COMP_W(NNQ_TAP_W)
  ) u_energy (
      .clk     (clk),
      .re_i    (tap_re),
      .im_i    (tap_im),
      .energy_o(energy)
  );

  // ---------------------------------------------------------------------------
  // In-band response of the centroids
  // ---------------------------------------------------------------------------

  // b[k] = w[k - 1] + 2 w[k] + w[k + 1], zero outside the taps. The receive
  // filter leaves the band near half the sample rate empty, so the part of the
  // start spike that lies there never adapts, and [1 2 1] keeps it out of the
  // centroids without moving the centroid of a delayed response.
  typedef logic signed [BandW-1:0] band_comp_t;

  localparam int unsigned BandEnergyW = 2 * BandW;

  tap_comp_t  padded_re[NNQ_FILTERS][NNQ_NUM_TAPS+2];
  tap_comp_t  padded_im[NNQ_FILTERS][NNQ_NUM_TAPS+2];
  band_comp_t band_re  [NNQ_FILTERS][  NNQ_NUM_TAPS];
  band_comp_t band_im  [NNQ_FILTERS][  NNQ_NUM_TAPS];

  always_comb begin
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      padded_re[f][0] = '0;
      padded_im[f][0] = '0;
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        padded_re[f][k+1] = bank_q[f][k].re;
        padded_im[f][k+1] = bank_q[f][k].im;
      end
      padded_re[f][NNQ_NUM_TAPS+1] = '0;
      padded_im[f][NNQ_NUM_TAPS+1] = '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        band_re[f][k] <= band_comp_t'(padded_re[f][k]) + (band_comp_t'(padded_re[f][k+1]) <<< 1)
            + band_comp_t'(padded_re[f][k+2]);
        band_im[f][k] <= band_comp_t'(padded_im[f][k]) + (band_comp_t'(padded_im[f][k+1]) <<< 1)
            + band_comp_t'(padded_im[f][k+2]);
      end
    end
  end

  logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][BandW-1:0] band_re_word;
  logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][BandW-1:0] band_im_word;
  logic [NNQ_NUM_TAPS-1:0][NNQ_FILTERS-1:0][BandEnergyW-1:0] band_energy;

  always_comb begin
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        band_re_word[f][k] = band_re[f][k];
        band_im_word[f][k] = band_im[f][k];
      end
    end
  end

  nnq_sup_energy #(
      .COMP_W(BandW)
  ) u_band_energy (
      .clk     (clk),
      .re_i    (band_re_word),
      .im_i    (band_im_word),
      .energy_o(band_energy)
  );

  // ---------------------------------------------------------------------------
  // Energy sums, moments and reversal point
  // ---------------------------------------------------------------------------

  nnq_sup_metrics u_metrics (
      .clk          (clk),
      .energy_i     (energy),
      .band_energy_i(band_energy),
      .norm_o       (norm_o),
      .walk_norm_o  (walk_norm_o),
      .moment_o     (moment_o),
      .moment_abs_o (moment_abs_o),
      .rebuild_r_o  (rebuild_r_o)
  );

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
