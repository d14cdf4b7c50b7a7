// =============================================================================
// nnq_cdc_ifft_stage.sv : inverse decimation-in-time stage of one span
// =============================================================================

module nnq_cdc_ifft_stage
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
    // Spans 1 and 2 have only the twiddles 1 and +j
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

  // t = rnd(b conj(T), 14) stays below 2^16 in magnitude, so 17 bits hold it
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

  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][H-1:0] points_q;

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

        logic signed   [ProdW-1:0] prod_re;
        logic signed   [ProdW-1:0] prod_im;
        nnq_cdc_spec_t             a_q;
        term_t                     t_q;

        // Conjugate twiddle with its rounding in one tree
        assign prod_re = ProdW'(b.re) * ProdW'(Tw.re) + ProdW'(b.im) * ProdW'(Tw.im) + Round;
        assign prod_im = ProdW'(b.im) * ProdW'(Tw.re) - ProdW'(b.re) * ProdW'(Tw.im) + Round;

        always_ff @(posedge clk) begin
          a_q    <= a;
          t_q.re <= TermW'(prod_re >>> Shift);
          t_q.im <= TermW'(prod_im >>> Shift);
        end

        always_ff @(posedge clk) begin
          points_q[pol][Top].re    <= sat(SumW'(a_q.re) + SumW'(t_q.re));
          points_q[pol][Top].im    <= sat(SumW'(a_q.im) + SumW'(t_q.im));
          points_q[pol][Bottom].re <= sat(SumW'(a_q.re) - SumW'(t_q.re));
          points_q[pol][Bottom].im <= sat(SumW'(a_q.im) - SumW'(t_q.im));
        end

      end else if (Offset == 0) begin : g_one
        always_ff @(posedge clk) begin
          points_q[pol][Top].re    <= sat(SumW'(a.re) + SumW'(b.re));
          points_q[pol][Top].im    <= sat(SumW'(a.im) + SumW'(b.im));
          points_q[pol][Bottom].re <= sat(SumW'(a.re) - SumW'(b.re));
          points_q[pol][Bottom].im <= sat(SumW'(a.im) - SumW'(b.im));
        end

      end else begin : g_plus_j
        // t = jb, a swap of the parts and a change of one sign
        always_ff @(posedge clk) begin
          points_q[pol][Top].re    <= sat(SumW'(a.re) - SumW'(b.im));
          points_q[pol][Top].im    <= sat(SumW'(a.im) + SumW'(b.re));
          points_q[pol][Bottom].re <= sat(SumW'(a.re) + SumW'(b.im));
          points_q[pol][Bottom].im <= sat(SumW'(a.im) - SumW'(b.re));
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
  a_odd_follows_even : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_o.tag.valid && !half_o.tag.odd |=> half_o.tag.valid && half_o.tag.odd
  );
  // verilog_format: on
`endif

endmodule
