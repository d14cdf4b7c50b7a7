// =============================================================================
// nnq_cdc_split.sv : first forward stage over the whole block
// =============================================================================

module nnq_cdc_split
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    parameter type frame_half_t = struct packed {
      nnq_cdc_tag_t                                        tag;
      nnq_cdc_smp_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    },
    parameter type spec_half_t = struct packed {
      nnq_cdc_tag_t                                         tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    },
    localparam int unsigned N = CFG.FFT_SIZE,
    localparam int unsigned H = N / 2
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // The framer's stamp is always 0, and the multiply writes the real one
    input frame_half_t half_i,
    // verilator lint_on UNUSEDSIGNAL

    output spec_half_t half_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned SmpW = NNQ_CDC_SMP_W;
  localparam int unsigned SpecW = NNQ_CDC_SPEC_W;
  localparam int unsigned TwW = NNQ_CDC_TW_W;
  localparam int unsigned SumW = SmpW + 1;
  localparam int unsigned ProdW = SumW + TwW + 1;

  // The points enter scaled by 2^7, so rnd(2^7 (a + b), 1) is (a + b) 2^6
  // and rnd(2^7 (a - b) T, 15) is rnd((a - b) T, 8). The sum half needs no
  // adder and the product stays narrow.
  localparam int unsigned SumShift = NNQ_CDC_IN_SHIFT - 1;
  localparam int unsigned DiffShift = NNQ_CDC_FWD_SHIFT - NNQ_CDC_IN_SHIFT;
  localparam int unsigned RoundW = ProdW - DiffShift;

  localparam logic signed [ProdW-1:0] Round = ProdW'(1) <<< (DiffShift - 1);

  typedef struct packed {
    logic signed [SumW-1:0] re;
    logic signed [SumW-1:0] im;
  } pair_sum_t;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic         take_a;
  logic         take_b;
  logic         held_q;
  logic         even_q;
  logic         odd_q;
  nnq_cdc_tag_t tag_q;

  assign take_a = half_i.tag.valid & ~half_i.tag.odd;
  assign take_b = half_i.tag.valid & half_i.tag.odd;

  // Half-block A waits for its B across any gap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      even_q <= 1'b0;
      odd_q  <= 1'b0;
      tag_q  <= '0;
    end else begin
      if (take_a) begin
        held_q <= 1'b1;
      end else if (take_b) begin
        held_q <= 1'b0;
      end
      even_q      <= take_b;
      odd_q       <= even_q;
      tag_q.valid <= even_q | odd_q;
      tag_q.odd   <= odd_q;
      tag_q.stamp <= '0;
    end
  end

  assign half_o.tag = tag_q;

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------

  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][H-1:0] points_q;
  logic          [NNQ_CDC_POLS-1:0][H-1:0] overflow;

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
    for (genvar lane = 0; lane < H; lane++) begin : g_lane
      localparam nnq_cdc_tw_t Tw = cdc_twiddle(N, lane);

      nnq_cdc_smp_t               a_q;
      pair_sum_t                  sum_q;
      pair_sum_t                  diff_q;
      logic signed   [ ProdW-1:0] prod_re;
      logic signed   [ ProdW-1:0] prod_im;
      logic signed   [RoundW-1:0] round_re;
      logic signed   [RoundW-1:0] round_im;
      nnq_cdc_spec_t              even;
      nnq_cdc_spec_t              odd;

      // Hold A
      always_ff @(posedge clk) begin
        if (take_a) begin
          a_q <= half_i.points[pol][lane];
        end
      end

      // Sum and difference, held for the odd half
      always_ff @(posedge clk) begin
        if (take_b) begin
          sum_q.re  <= SumW'(a_q.re) + SumW'(half_i.points[pol][lane].re);
          sum_q.im  <= SumW'(a_q.im) + SumW'(half_i.points[pol][lane].im);
          diff_q.re <= SumW'(a_q.re) - SumW'(half_i.points[pol][lane].re);
          diff_q.im <= SumW'(a_q.im) - SumW'(half_i.points[pol][lane].im);
        end
      end

      // Even half
      assign even.re = SpecW'(sum_q.re) <<< SumShift;
      assign even.im = SpecW'(sum_q.im) <<< SumShift;

      // Odd half, twiddle T(lane)
      assign prod_re = ProdW'(diff_q.re) * ProdW'(Tw.re) - ProdW'(diff_q.im) * ProdW'(Tw.im) + Round;
      assign prod_im = ProdW'(diff_q.re) * ProdW'(Tw.im) + ProdW'(diff_q.im) * ProdW'(Tw.re) + Round;
      assign round_re = RoundW'(prod_re >>> DiffShift);
      assign round_im = RoundW'(prod_im >>> DiffShift);
      assign odd.re = SpecW'(round_re);
      assign odd.im = SpecW'(round_im);

      assign overflow[pol][lane] = (round_re != RoundW'(odd.re)) || (round_im != RoundW'(odd.im));

      always_ff @(posedge clk) begin
        points_q[pol][lane] <= even_q ? even : odd;
      end
    end
  end

  assign half_o.points = points_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  a_no_second_a : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_a |-> !held_q
  );

  a_no_b_without_a : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_b |-> held_q
  );

  a_even_latency : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_b |-> ##NNQ_CDC_LAT_SPLIT half_o.tag.valid && !half_o.tag.odd
  );

  a_odd_follows_even : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_o.tag.valid && !half_o.tag.odd |=> half_o.tag.valid && half_o.tag.odd
  );

  a_odd_after_even : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_o.tag.valid && half_o.tag.odd |-> $past(half_o.tag.valid && !half_o.tag.odd)
  );

  a_no_overflow : assert property (
    @(posedge clk) disable iff (!rst_n)
    odd_q |-> overflow == '0
  );
  // verilog_format: on
`endif

endmodule
