// =============================================================================
// nnq_cdc_combine_slice.sv : last inverse butterflies of a group of lanes
// =============================================================================

module nnq_cdc_combine_slice
  import nnq_cdc_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG   = NNQ_CDC_CFG_DEFAULT,
    parameter  int unsigned  FIRST = 0,
    parameter  int unsigned  LANES = CFG.FFT_SIZE / 4,
    localparam int unsigned  N     = CFG.FFT_SIZE
) (
    input  logic                                        clk,
    input  logic                                        valid_i,
    input  logic                                        odd_i,
    input  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][LANES-1:0] points_i,
    // y[n] and y[n + N/2] of each lane n
    output nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][LANES-1:0] low_o,
    output nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][LANES-1:0] high_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  // t = rnd(o conj(T), 14) stays below 2^16 in magnitude, so 17 bits hold it
  localparam int unsigned SpecW = NNQ_CDC_SPEC_W;
  localparam int unsigned TwW = NNQ_CDC_TW_W;
  localparam int unsigned TermW = SpecW + 1;
  localparam int unsigned SumW = SpecW + 2;
  localparam int unsigned ProdW = SpecW + TwW + 1;
  localparam int unsigned Shift = NNQ_CDC_TW_FRAC;

  localparam logic signed [ProdW-1:0] Round = ProdW'(1) <<< (Shift - 1);

  typedef struct packed {
    logic signed [TermW-1:0] re;
    logic signed [TermW-1:0] im;
  } term_t;

  function automatic logic signed [SpecW-1:0] sat(logic signed [SumW-1:0] value);
    logic [SumW-SpecW:0] upper;
    upper = value[SumW-1:SpecW-1];
    if (upper == '0 || upper == '1) begin
      return value[SpecW-1:0];
    end
    return {value[SumW-1], {(SpecW - 1) {~value[SumW-1]}}};
  endfunction

  // ---------------------------------------------------------------------------
  // Butterflies
  // ---------------------------------------------------------------------------

  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][LANES-1:0] low_q;
  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][LANES-1:0] high_q;
  logic                                        take_even;

  // The even half is found here from the tag, so the tag's flops drive the
  // slice directly
  assign take_even = valid_i && !odd_i;

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam nnq_cdc_tw_t Tw = cdc_twiddle(N, FIRST + lane);

      nnq_cdc_spec_t             odd;
      logic signed   [ProdW-1:0] prod_re;
      logic signed   [ProdW-1:0] prod_im;
      nnq_cdc_spec_t             even_q;
      term_t                     t_q;

      assign odd = points_i[pol][lane];

      // The even half waits one cycle for its odd half
      always_ff @(posedge clk) begin
        if (take_even) begin
          even_q <= points_i[pol][lane];
        end
      end

      // Conjugate twiddle with its rounding in one tree
      assign prod_re = ProdW'(odd.re) * ProdW'(Tw.re) + ProdW'(odd.im) * ProdW'(Tw.im) + Round;
      assign prod_im = ProdW'(odd.im) * ProdW'(Tw.re) - ProdW'(odd.re) * ProdW'(Tw.im) + Round;

      always_ff @(posedge clk) begin
        t_q.re <= TermW'(prod_re >>> Shift);
        t_q.im <= TermW'(prod_im >>> Shift);
      end

      always_ff @(posedge clk) begin
        low_q[pol][lane].re  <= sat(SumW'(even_q.re) + SumW'(t_q.re));
        low_q[pol][lane].im  <= sat(SumW'(even_q.im) + SumW'(t_q.im));
        high_q[pol][lane].re <= sat(SumW'(even_q.re) - SumW'(t_q.re));
        high_q[pol][lane].im <= sat(SumW'(even_q.im) - SumW'(t_q.im));
      end
    end
  end

  assign low_o  = low_q;
  assign high_o = high_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (FIRST + LANES <= N / 2)
    else $fatal(1, "combine slice lanes must lie within N/2");
  end
`endif

endmodule
