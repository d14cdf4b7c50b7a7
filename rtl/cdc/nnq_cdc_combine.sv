// =============================================================================
// nnq_cdc_combine.sv : last inverse stage, even and odd halves
// =============================================================================

module nnq_cdc_combine
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    parameter type spec_half_t = struct packed {
      nnq_cdc_tag_t                                         tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    },
    parameter type time_block_t = struct packed {
      nnq_cdc_tag_t                                       tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE-1:0] points;
    },
    localparam int unsigned N = CFG.FFT_SIZE,
    localparam int unsigned H = N / 2
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  spec_half_t  half_i,
    output time_block_t block_o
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
  // Control
  // ---------------------------------------------------------------------------

  logic                               take_even;
  logic                               take_odd;
  logic                               term_valid_q;
  logic         [NNQ_CDC_STAMP_W-1:0] term_stamp_q;
  nnq_cdc_tag_t                       tag_q;

  assign take_even = half_i.tag.valid & ~half_i.tag.odd;
  assign take_odd  = half_i.tag.valid & half_i.tag.odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
      term_stamp_q <= '0;
      tag_q        <= '0;
    end else begin
      term_valid_q <= take_odd;
      term_stamp_q <= half_i.tag.stamp;
      tag_q.valid  <= term_valid_q;
      tag_q.odd    <= 1'b0;
      tag_q.stamp  <= term_stamp_q;
    end
  end

  assign block_o.tag = tag_q;

  // ---------------------------------------------------------------------------
  // Butterflies
  // ---------------------------------------------------------------------------

  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][N-1:0] points_q;

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
    for (genvar lane = 0; lane < H; lane++) begin : g_lane
      localparam nnq_cdc_tw_t Tw = cdc_twiddle(N, lane);

      nnq_cdc_spec_t             odd;
      logic signed   [ProdW-1:0] prod_re;
      logic signed   [ProdW-1:0] prod_im;
      nnq_cdc_spec_t             even_q;
      term_t                     t_q;

      assign odd = half_i.points[pol][lane];

      // The even half waits one cycle for its odd half
      always_ff @(posedge clk) begin
        if (take_even) begin
          even_q <= half_i.points[pol][lane];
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
        points_q[pol][lane].re   <= sat(SumW'(even_q.re) + SumW'(t_q.re));
        points_q[pol][lane].im   <= sat(SumW'(even_q.im) + SumW'(t_q.im));
        points_q[pol][lane+H].re <= sat(SumW'(even_q.re) - SumW'(t_q.re));
        points_q[pol][lane+H].im <= sat(SumW'(even_q.im) - SumW'(t_q.im));
      end
    end
  end

  assign block_o.points = points_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  a_even_then_odd : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_even |=> take_odd
  );

  a_odd_after_even : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_odd |-> $past(take_even)
  );

  a_one_stamp : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_odd |-> half_i.tag.stamp == $past(half_i.tag.stamp)
  );

  a_block_latency : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_even |-> ##NNQ_CDC_LAT_CMB block_o.tag.valid
  );

  a_block_single : assert property (
    @(posedge clk) disable iff (!rst_n)
    block_o.tag.valid |=> !block_o.tag.valid
  );
  // verilog_format: on
`endif

endmodule
