// =============================================================================
// nnq_cdc_mult_slice.sv : spectral multiply of a group of lanes
// =============================================================================

module nnq_cdc_mult_slice
  import nnq_cdc_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG   = NNQ_CDC_CFG_DEFAULT,
    parameter  int unsigned  LANES = CFG.FFT_SIZE / 4,
    localparam int unsigned  N     = CFG.FFT_SIZE
) (
    input  logic                                        clk,
    input  logic                                        odd_i,
    input  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][LANES-1:0] points_i,
    input  nnq_cdc_coef_t [       LANES-1:0]            even_coef_i,
    input  nnq_cdc_coef_t [       LANES-1:0]            odd_coef_i,
    output nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][LANES-1:0] points_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned ProdW = NNQ_CDC_SPEC_W + NNQ_CDC_COEF_W;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned RoundW = SumW - NNQ_CDC_COEF_FRAC;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [RoundW-1:0] round_t;
  typedef logic signed [NNQ_CDC_SPEC_W-1:0] spec_word_t;
  typedef nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][LANES-1:0] points_t;

  typedef struct packed {
    prod_t re_re;
    prod_t im_im;
    prod_t re_im;
    prod_t im_re;
  } partial_t;

  localparam sum_t RoundHalf = sum_t'(1) << (NNQ_CDC_COEF_FRAC - 1);
  localparam round_t SpecMax = round_t'({1'b0, {(NNQ_CDC_SPEC_W - 1) {1'b1}}});
  localparam round_t SpecMin = -SpecMax - round_t'(1);

  function automatic spec_word_t saturate(sum_t value);
    round_t rounded;
    rounded = round_t'((value + RoundHalf) >>> NNQ_CDC_COEF_FRAC);
    if (rounded > SpecMax) begin
      return spec_word_t'(SpecMax);
    end
    if (rounded < SpecMin) begin
      return spec_word_t'(SpecMin);
    end
    return spec_word_t'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient select (cycle m + 1)
  // ---------------------------------------------------------------------------

  points_t                   select_points_q;
  nnq_cdc_coef_t [LANES-1:0] select_coef_q;

  always_ff @(posedge clk) begin
    select_points_q <= points_i;
    for (int i = 0; i < LANES; i++) begin
      select_coef_q[i] <= odd_i ? odd_coef_i[i] : even_coef_i[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products (cycle m + 2)
  // ---------------------------------------------------------------------------

  partial_t [NNQ_CDC_POLS-1:0][LANES-1:0] prod_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      for (int i = 0; i < LANES; i++) begin
        prod_q[pol][i].re_re <= prod_t'(select_points_q[pol][i].re) * prod_t'(select_coef_q[i].re);
        prod_q[pol][i].im_im <= prod_t'(select_points_q[pol][i].im) * prod_t'(select_coef_q[i].im);
        prod_q[pol][i].re_im <= prod_t'(select_points_q[pol][i].re) * prod_t'(select_coef_q[i].im);
        prod_q[pol][i].im_re <= prod_t'(select_points_q[pol][i].im) * prod_t'(select_coef_q[i].re);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum, rounding and saturation (cycle m + 3)
  // ---------------------------------------------------------------------------

  points_t out_points_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      for (int i = 0; i < LANES; i++) begin
        out_points_q[pol][i].re <= saturate(
            sum_t'(prod_q[pol][i].re_re) - sum_t'(prod_q[pol][i].im_im)
        );
        out_points_q[pol][i].im <= saturate(
            sum_t'(prod_q[pol][i].re_im) + sum_t'(prod_q[pol][i].im_re)
        );
      end
    end
  end

  assign points_o = out_points_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (LANES >= 1 && LANES <= N / 2)
    else $fatal(1, "LANES must be 1 to N/2");
  end
`endif

endmodule
