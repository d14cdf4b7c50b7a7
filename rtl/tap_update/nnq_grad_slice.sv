// =============================================================================
// nnq_grad_slice.sv : block gradient of one filter over a tap group
// =============================================================================

module nnq_grad_slice
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t    CFG  = NNQ_CFG_DEFAULT,
    parameter int unsigned TAPS = NNQ_NUM_TAPS,
    parameter int unsigned PAD  = 2,
    localparam int unsigned G = CFG.GRAD_SYMS,
    localparam int unsigned ProdW = NNQ_E_W + NNQ_BFI_W + 1,
    localparam int unsigned GradW = ProdW + $clog2(G)
) (
    input logic clk,

    input nnq_e_t [G-1:0]                          e_i,
    input logic   [G-1:0][TAPS-1:0][NNQ_BFI_W-1:0] sample_re_i,
    input logic   [G-1:0][TAPS-1:0][NNQ_BFI_W-1:0] sample_im_i,

    output logic [TAPS-1:0][GradW-1:0] g_re_o,
    output logic [TAPS-1:0][GradW-1:0] g_im_o
);

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [GradW-1:0] grad_t;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  // Every input is registered at the slice edge, so a slice laid out alone
  // starts its multipliers from its own flops.
  nnq_e_t [G-1:0]                          e_q;
  logic   [G-1:0][TAPS-1:0][NNQ_BFI_W-1:0] sample_re_q;
  logic   [G-1:0][TAPS-1:0][NNQ_BFI_W-1:0] sample_im_q;

  always_ff @(posedge clk) begin
    e_q         <= e_i;
    sample_re_q <= sample_re_i;
    sample_im_q <= sample_im_i;
  end

  // ---------------------------------------------------------------------------
  // Real products
  // ---------------------------------------------------------------------------

  // The four real products of e conj(c) are registered apart, and their
  // signs are applied in the sum, so this stage holds one multiplier.
  typedef struct packed {
    prod_t rr;
    prod_t ii;
    prod_t ir;
    prod_t ri;
  } part_t;

  part_t [TAPS-1:0][G-1:0] part_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < TAPS; k++) begin
      for (int j = 0; j < G; j++) begin
        part_q[k][j].rr <= ProdW'(e_q[j].re) * ProdW'($signed(sample_re_q[j][k]));
        part_q[k][j].ii <= ProdW'(e_q[j].im) * ProdW'($signed(sample_im_q[j][k]));
        part_q[k][j].ir <= ProdW'(e_q[j].im) * ProdW'($signed(sample_re_q[j][k]));
        part_q[k][j].ri <= ProdW'(e_q[j].re) * ProdW'($signed(sample_im_q[j][k]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum over the gradient symbols
  // ---------------------------------------------------------------------------

  // re = sum rr + ii and im = sum ir - ri, each one sum of 2G terms
  grad_t [TAPS-1:0] sum_re;
  grad_t [TAPS-1:0] sum_im;

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      sum_re[k] = '0;
      sum_im[k] = '0;
      for (int j = 0; j < G; j++) begin
        sum_re[k] = sum_re[k] + GradW'(part_q[k][j].rr) + GradW'(part_q[k][j].ii);
        sum_im[k] = sum_im[k] + GradW'(part_q[k][j].ir) - GradW'(part_q[k][j].ri);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum register and alignment pad
  // ---------------------------------------------------------------------------

  // The pad stages bring the gradient to the accumulator write cycle. The last
  // of the PAD + 1 stages is the input register of the tap filter.
  if (PAD == 0) begin : g_no_pad
    assign g_re_o = sum_re;
    assign g_im_o = sum_im;
  end else begin : g_pad
    grad_t [PAD-1:0][TAPS-1:0] pipe_re;
    grad_t [PAD-1:0][TAPS-1:0] pipe_im;

    always_ff @(posedge clk) begin
      pipe_re[0] <= sum_re;
      pipe_im[0] <= sum_im;
      for (int i = 1; i < PAD; i++) begin
        pipe_re[i] <= pipe_re[i-1];
        pipe_im[i] <= pipe_im[i-1];
      end
    end

    assign g_re_o = pipe_re[PAD-1];
    assign g_im_o = pipe_im[PAD-1];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned ProdMag = 2 ** (NNQ_E_W + NNQ_BFI_W - 2);

  initial begin
    assert (2 * G * ProdMag < 2 ** (GradW - 1))
    else $fatal(1, "gradient width %0d too small for %0d symbols", GradW, G);
  end

  a_product_known :
  assert property (@(posedge clk) !$isunknown(
      {e_q, sample_re_q, sample_im_q}
  ) |=> !$isunknown(
      part_q
  ));
`endif

endmodule
