// =============================================================================
// nnq_cdc_inverse_cover.sv : cover points of inverse butterfly saturation
// =============================================================================

// Bound into every inverse stage and into the combine. A stage pairs lanes
// within one half, the combine pairs the held even half with the odd half.
module nnq_cdc_inverse_cover
  import nnq_cdc_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG     = NNQ_CDC_CFG_DEFAULT,
    parameter  int unsigned  SPAN    = 1,
    parameter  bit           COMBINE = 1'b0,
    localparam int unsigned  N       = CFG.FFT_SIZE,
    localparam int unsigned  H       = N / 2
) (
    // verilator lint_off UNUSEDSIGNAL
    // The stamp of the tag is not read
    input logic                                    clk,
    input logic                                    rst_n,
    input nnq_cdc_tag_t                            tag,
    input nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][H-1:0] points
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned SpecW = NNQ_CDC_SPEC_W;
  localparam int unsigned ProdW = SpecW + NNQ_CDC_TW_W + 1;
  localparam int unsigned SumW = SpecW + 2;
  localparam int unsigned Pairs = COMBINE ? H : H / 2;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef nnq_cdc_tw_t [Pairs-1:0] twiddles_t;

  localparam prod_t Round = prod_t'(1) <<< (NNQ_CDC_TW_FRAC - 1);
  localparam sum_t Max = sum_t'((1 << (SpecW - 1)) - 1);
  localparam sum_t Min = -Max - sum_t'(1);

  // Twiddle of each butterfly, as the stage takes it
  function automatic twiddles_t twiddles();
    twiddles_t table_tw;
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      table_tw[pair] = COMBINE ? cdc_twiddle(N, pair) :
          cdc_twiddle(N, (pair % SPAN) * N / (2 * SPAN));
    end
    return table_tw;
  endfunction

  localparam twiddles_t Twiddles = twiddles();

  function automatic logic clipped(nnq_cdc_spec_t a, nnq_cdc_spec_t b, nnq_cdc_tw_t tw);
    prod_t prod_re;
    prod_t prod_im;
    sum_t t_re;
    sum_t t_im;
    sum_t sums[4];
    prod_re = prod_t'(b.re) * prod_t'(tw.re) + prod_t'(b.im) * prod_t'(tw.im) + Round;
    prod_im = prod_t'(b.im) * prod_t'(tw.re) - prod_t'(b.re) * prod_t'(tw.im) + Round;
    t_re    = sum_t'(prod_re >>> NNQ_CDC_TW_FRAC);
    t_im    = sum_t'(prod_im >>> NNQ_CDC_TW_FRAC);
    sums[0] = sum_t'(a.re) + sum_t'(t_re);
    sums[1] = sum_t'(a.im) + sum_t'(t_im);
    sums[2] = sum_t'(a.re) - sum_t'(t_re);
    sums[3] = sum_t'(a.im) - sum_t'(t_im);
    clipped = 1'b0;
    for (int s = 0; s < 4; s++) begin
      clipped |= sums[s] > Max || sums[s] < Min;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Butterflies of the half or of the block
  // ---------------------------------------------------------------------------

  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][H-1:0] even_q;
  logic                                    active;
  logic          [NNQ_CDC_POLS-1:0]        saturated;

  always_ff @(posedge clk) begin
    if (tag.valid && !tag.odd) begin
      even_q <= points;
    end
  end

  assign active = COMBINE ? tag.valid && tag.odd : tag.valid;

  always_comb begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      saturated[pol] = 1'b0;
      for (int unsigned pair = 0; pair < Pairs; pair++) begin
        if (COMBINE) begin
          saturated[pol] |= clipped(even_q[pol][pair], points[pol][pair], Twiddles[pair]);
        end else begin
          saturated[pol] |= clipped(
              points[pol][(pair/SPAN)*2*SPAN+pair%SPAN],
              points[pol][(pair/SPAN)*2*SPAN+pair%SPAN+SPAN],
              Twiddles[pair]
          );
        end
      end
    end
  end

  c_inverse_sat_x :
  cover property (@(posedge clk) disable iff (!rst_n)
      !COMBINE && active && saturated[NNQ_CDC_POL_X]);
  c_inverse_sat_y :
  cover property (@(posedge clk) disable iff (!rst_n)
      !COMBINE && active && saturated[NNQ_CDC_POL_Y]);
  c_combine_sat_x :
  cover property (@(posedge clk) disable iff (!rst_n)
      COMBINE && active && saturated[NNQ_CDC_POL_X]);
  c_combine_sat_y :
  cover property (@(posedge clk) disable iff (!rst_n)
      COMBINE && active && saturated[NNQ_CDC_POL_Y]);

endmodule
