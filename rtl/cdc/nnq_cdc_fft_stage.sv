// =============================================================================
// nnq_cdc_fft_stage.sv : forward decimation-in-frequency stage of one span
// =============================================================================

module nnq_cdc_fft_stage
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    parameter int unsigned SPAN = 1,
    parameter type spec_half_t = struct packed {
      nnq_cdc_tag_t                                         tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    },
    localparam int unsigned N = CFG.FFT_SIZE,
    localparam int unsigned H = N / 2,
    // Spans 2 and 1 have only the twiddles 1 and -j
    localparam bit GENERAL = SPAN > 2,
    localparam int unsigned LATENCY = GENERAL ? 2 : 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  spec_half_t half_i,
    output spec_half_t half_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned SpecW = NNQ_CDC_SPEC_W;
  localparam int unsigned TwW = NNQ_CDC_TW_W;
  localparam int unsigned SumW = SpecW + 1;
  localparam int unsigned RndW = SpecW + 2;
  localparam int unsigned ProdW = SumW + TwW + 1;
  localparam int unsigned Shift = NNQ_CDC_FWD_SHIFT;
  localparam int unsigned RoundW = ProdW - Shift;

  localparam logic signed [ProdW-1:0] Round = ProdW'(1) <<< (Shift - 1);

  typedef struct packed {
    logic signed [SumW-1:0] re;
    logic signed [SumW-1:0] im;
  } diff_t;

  // ---------------------------------------------------------------------------
  // Tag
  // ---------------------------------------------------------------------------

  nnq_cdc_tag_t [LATENCY-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= half_i.tag;
      for (int stage = 1; stage < LATENCY; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign half_o.tag = tag_q[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Butterflies
  // ---------------------------------------------------------------------------

  // Validity of the values entering the last register stage
  logic                                      check_valid;
  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][  H-1:0] points_q;
  logic          [NNQ_CDC_POLS-1:0][H/2-1:0] overflow;

  assign check_valid = GENERAL ? tag_q[0].valid : half_i.tag.valid;

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
    for (genvar fly = 0; fly < H / 2; fly++) begin : g_fly
      localparam int unsigned Offset = fly % SPAN;
      localparam int unsigned Top = (fly / SPAN) * 2 * SPAN + Offset;
      localparam int unsigned Bottom = Top + SPAN;

      nnq_cdc_spec_t a;
      nnq_cdc_spec_t b;

      assign a = half_i.points[pol][Top];
      assign b = half_i.points[pol][Bottom];

      if (GENERAL) begin : g_general
        localparam nnq_cdc_tw_t Tw = cdc_twiddle(N, Offset * N / (2 * SPAN));

        nnq_cdc_spec_t              sum_q;
        diff_t                      diff_q;
        logic signed   [  RndW-1:0] sum_re;
        logic signed   [  RndW-1:0] sum_im;
        logic signed   [ ProdW-1:0] prod_re;
        logic signed   [ ProdW-1:0] prod_im;
        logic signed   [RoundW-1:0] round_re;
        logic signed   [RoundW-1:0] round_im;
        nnq_cdc_spec_t              twiddled;

        // Rounded sum (one adder with carry in) and difference
        assign sum_re = RndW'(a.re) + RndW'(b.re) + RndW'(1);
        assign sum_im = RndW'(a.im) + RndW'(b.im) + RndW'(1);

        always_ff @(posedge clk) begin
          sum_q.re  <= SpecW'(sum_re >>> 1);
          sum_q.im  <= SpecW'(sum_im >>> 1);
          diff_q.re <= SumW'(a.re) - SumW'(b.re);
          diff_q.im <= SumW'(a.im) - SumW'(b.im);
        end

        // Constant twiddle with its rounding in one tree
        assign prod_re = ProdW'(diff_q.re) * ProdW'(Tw.re) - ProdW'(diff_q.im) * ProdW'(Tw.im) + Round;
        assign prod_im = ProdW'(diff_q.re) * ProdW'(Tw.im) + ProdW'(diff_q.im) * ProdW'(Tw.re) + Round;
        assign round_re = RoundW'(prod_re >>> Shift);
        assign round_im = RoundW'(prod_im >>> Shift);
        assign twiddled.re = SpecW'(round_re);
        assign twiddled.im = SpecW'(round_im);

        assign overflow[pol][fly] = (round_re != RoundW'(twiddled.re)) ||
            (round_im != RoundW'(twiddled.im));

        always_ff @(posedge clk) begin
          points_q[pol][Top]    <= sum_q;
          points_q[pol][Bottom] <= twiddled;
        end

      end else begin : g_trivial
        logic signed   [RndW-1:0] sum_re;
        logic signed   [RndW-1:0] sum_im;
        logic signed   [RndW-1:0] diff_re;
        logic signed   [RndW-1:0] diff_im;
        nnq_cdc_spec_t            rotated;

        assign sum_re = RndW'(a.re) + RndW'(b.re) + RndW'(1);
        assign sum_im = RndW'(a.im) + RndW'(b.im) + RndW'(1);

        // (a - b)(-j) is a swap of the parts and a change of one sign
        if (Offset == 0) begin : g_one
          assign diff_re = RndW'(a.re) - RndW'(b.re) + RndW'(1);
          assign diff_im = RndW'(a.im) - RndW'(b.im) + RndW'(1);
        end else begin : g_minus_j
          assign diff_re = RndW'(a.im) - RndW'(b.im) + RndW'(1);
          assign diff_im = RndW'(b.re) - RndW'(a.re) + RndW'(1);
        end

        assign rotated.re = SpecW'(diff_re >>> 1);
        assign rotated.im = SpecW'(diff_im >>> 1);

        assign overflow[pol][fly] = (diff_re[RndW-1] != diff_re[RndW-2]) ||
            (diff_im[RndW-1] != diff_im[RndW-2]);

        always_ff @(posedge clk) begin
          points_q[pol][Top].re <= SpecW'(sum_re >>> 1);
          points_q[pol][Top].im <= SpecW'(sum_im >>> 1);
          points_q[pol][Bottom] <= rotated;
        end
      end
    end
  end

  assign half_o.points = points_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam logic signed [NNQ_CDC_TW_W-1:0] TwOne = 1 << NNQ_CDC_TW_FRAC;
  localparam nnq_cdc_tw_t One = cdc_twiddle(N, 0);
  localparam nnq_cdc_tw_t MinusJ = cdc_twiddle(N, N / 4);

  initial begin
    assert (SPAN >= 1 && SPAN <= H / 2 && (SPAN & (SPAN - 1)) == 0)
    else $fatal(1, "span must be a power of two up to N/4");
    assert (One.re == TwOne && One.im == 0 && MinusJ.re == 0 && MinusJ.im == -TwOne)
    else $fatal(1, "twiddles of spans 1 and 2 must be 1 and -j");
  end

  // verilog_format: off
  a_no_overflow : assert property (
    @(posedge clk) disable iff (!rst_n)
    check_valid |-> overflow == '0
  );

  a_odd_follows_even : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_o.tag.valid && !half_o.tag.odd |=> half_o.tag.valid && half_o.tag.odd
  );
  // verilog_format: on
`endif

endmodule
