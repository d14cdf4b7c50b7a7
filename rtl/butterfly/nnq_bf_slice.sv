// =============================================================================
// nnq_bf_slice.sv : one output polarization for a group of symbols
// =============================================================================

module nnq_bf_slice
  import nnq_pkg::*;
#(
    parameter  int unsigned SYMS = 1,
    localparam int unsigned SPAN = 2 * SYMS + NNQ_HIST_BF - 1
) (
    input  logic                                                      clk,
    input  logic     [NNQ_LANES-1:0][        SPAN-1:0][NNQ_BFI_W-1:0] window_i,
    input  nnq_tap_t [ NNQ_POLS-1:0][NNQ_NUM_TAPS-1:0]                taps_i,
    // Saturated sums, registered by the butterfly
    output nnq_y_t   [     SYMS-1:0]                                  y_o
);

  // ---------------------------------------------------------------------------
  // Widths and term layout
  // ---------------------------------------------------------------------------

  localparam int unsigned PROD_W = NNQ_TAP_W + NNQ_BFI_W;
  localparam int unsigned TERMS = NNQ_POLS * NNQ_NUM_TAPS * 2;
  localparam int unsigned NEG_TERMS = NNQ_POLS * NNQ_NUM_TAPS;

  localparam int unsigned RE = 0;
  localparam int unsigned IM = 1;

  localparam int unsigned LANE_I[NNQ_POLS] = '{int'(NNQ_LANE_XI), int'(NNQ_LANE_YI)};
  localparam int unsigned LANE_Q[NNQ_POLS] = '{int'(NNQ_LANE_XQ), int'(NNQ_LANE_YQ)};

  typedef logic signed [NNQ_BFI_W-1:0] sample_t;
  typedef logic [TERMS-1:0][PROD_W-1:0] terms_t;

  function automatic logic [PROD_W-1:0] mul(logic signed [NNQ_TAP_W-1:0] tap,
                                            logic signed [NNQ_BFI_W-1:0] sample);
    logic signed [PROD_W-1:0] tap_ext;
    logic signed [PROD_W-1:0] sample_ext;
    tap_ext    = PROD_W'(tap);
    sample_ext = PROD_W'(sample);
    return tap_ext * sample_ext;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample select
  // ---------------------------------------------------------------------------

  // The window arrives shifted by d, so tap k of symbol n reads sample 2n - k
  sample_t [SYMS-1:0][NNQ_POLS-1:0][NNQ_NUM_TAPS-1:0] sel_re;
  sample_t [SYMS-1:0][NNQ_POLS-1:0][NNQ_NUM_TAPS-1:0] sel_im;

  always_comb begin
    for (int n = 0; n < SYMS; n++) begin
      for (int b = 0; b < NNQ_POLS; b++) begin
        for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
          sel_re[n][b][k] = window_i[LANE_I[b]][2*n+NNQ_HIST_BF-k];
          sel_im[n][b][k] = window_i[LANE_Q[b]][2*n+NNQ_HIST_BF-k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------

  // The subtracted products are stored inverted and the tree adds their +1
  // into its rounding bias, so no negation adder sits behind the multiplier.
  terms_t [SYMS-1:0][1:0] terms_q;

  always_ff @(posedge clk) begin
    for (int n = 0; n < SYMS; n++) begin
      for (int b = 0; b < NNQ_POLS; b++) begin
        for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
          terms_q[n][RE][2*(b*NNQ_NUM_TAPS+k)]   <= mul(taps_i[b][k].re, sel_re[n][b][k]);
          terms_q[n][RE][2*(b*NNQ_NUM_TAPS+k)+1] <= ~mul(taps_i[b][k].im, sel_im[n][b][k]);
          terms_q[n][IM][2*(b*NNQ_NUM_TAPS+k)]   <= mul(taps_i[b][k].re, sel_im[n][b][k]);
          terms_q[n][IM][2*(b*NNQ_NUM_TAPS+k)+1] <= mul(taps_i[b][k].im, sel_re[n][b][k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum trees
  // ---------------------------------------------------------------------------

  for (genvar n = 0; n < SYMS; n++) begin : g_sym

    nnq_bf_tree #(
        .TERMS    (TERMS),
        .TERM_W   (PROD_W),
        .NEG_TERMS(NEG_TERMS)
    ) u_tree_re (
        .clk    (clk),
        .terms_i(terms_q[n][RE]),
        .y_o    (y_o[n].re)
    );

    nnq_bf_tree #(
        .TERMS    (TERMS),
        .TERM_W   (PROD_W),
        .NEG_TERMS(0)
    ) u_tree_im (
        .clk    (clk),
        .terms_i(terms_q[n][IM]),
        .y_o    (y_o[n].im)
    );

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (SYMS >= 1)
    else $fatal(1, "slice needs at least one symbol");
  end
`endif

endmodule
