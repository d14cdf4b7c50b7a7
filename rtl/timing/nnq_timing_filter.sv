// =============================================================================
// nnq_timing_filter.sv : proportional-integral timing loop filter
// =============================================================================

module nnq_timing_filter
  import nnq_pkg::*;
#(
    parameter int unsigned SHIFT_W = 5,
    parameter int unsigned INTEG_W = 32
) (
    input  logic                        clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic signed [NNQ_TED_W-1:0] detect_i,
    input  logic                        valid_i,
    input  logic                        ted_en_i,
    input  logic        [  SHIFT_W-1:0] kp_shift_i,
    input  logic        [  SHIFT_W-1:0] ki_shift_i,
    output logic signed [NNQ_TED_W-1:0] ted_o,
    output logic                        ted_valid_o,
    output logic signed [  INTEG_W-1:0] integ_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  // The detector value sits at bit 16 of the integrator, which is also the
  // position of the word.
  localparam int unsigned FracW = 16;
  localparam int unsigned OutW = INTEG_W + 2;
  localparam int unsigned WordShiftedW = OutW - FracW;

  localparam logic signed [INTEG_W:0] IntegMax = (INTEG_W + 1)'((64'd1 << (INTEG_W - 1)) - 1);
  localparam logic signed [INTEG_W:0] IntegMin = -(INTEG_W + 1)'(64'd1 << (INTEG_W - 1));
  localparam logic signed [OutW-1:0] RoundBias = OutW'(1 << (FracW - 1));
  localparam logic signed [WordShiftedW-1:0] WordMax = WordShiftedW'((1 << (NNQ_TED_W - 1)) - 1);
  localparam logic signed [WordShiftedW-1:0] WordMin = -WordShiftedW'(1 << (NNQ_TED_W - 1));

  typedef logic signed [INTEG_W-1:0] integ_t;

  // ---------------------------------------------------------------------------
  // Stage 1: gains (cycle t + 13)
  // ---------------------------------------------------------------------------

  integ_t scaled;
  integ_t integ_step_s1;
  integ_t prop_s1;
  logic   en_s1;
  logic   valid_s1;

  assign scaled = {detect_i, FracW'(0)};

  always_ff @(posedge clk) begin
    integ_step_s1 <= scaled >>> ki_shift_i;
    prop_s1       <= scaled >>> kp_shift_i;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: integrator (cycle t + 14)
  // ---------------------------------------------------------------------------

  // Overflow shows in the two top bits of the sum. Both operands then share a
  // sign, so the limit is chosen by the sign of the integrator, which is
  // known at the start of the cycle, and the late overflow bit only steers
  // the final multiplexer.
  integ_t                  integ_q;
  logic signed [INTEG_W:0] integ_sum;
  logic                    integ_over;
  integ_t                  integ_limit;
  integ_t                  integ_next;
  integ_t                  prop_s2;
  logic                    en_s2;
  logic                    valid_s2;

  assign integ_sum   = (INTEG_W + 1)'(integ_q) + (INTEG_W + 1)'(integ_step_s1);
  assign integ_over  = integ_sum[INTEG_W] != integ_sum[INTEG_W-1];
  assign integ_limit = integ_q[INTEG_W-1] ? IntegMin[INTEG_W-1:0] : IntegMax[INTEG_W-1:0];
  assign integ_next  = integ_over ? integ_limit : integ_sum[INTEG_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q <= '0;
    end else if (valid_s1 && en_s1) begin
      integ_q <= integ_next;
    end
  end

  always_ff @(posedge clk) begin
    prop_s2 <= prop_s1;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: proportional path and rounding (cycle t + 15)
  // ---------------------------------------------------------------------------

  logic signed [OutW-1:0] out_s3;
  logic                   valid_s3;

  always_ff @(posedge clk) begin
    if (en_s2) begin
      out_s3 <= OutW'(integ_q) + OutW'(prop_s2) + RoundBias;
    end else begin
      out_s3 <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: word (cycle t + 16)
  // ---------------------------------------------------------------------------

  logic signed [WordShiftedW-1:0] word_shifted;
  logic signed [   NNQ_TED_W-1:0] ted_q;
  logic                           ted_valid_q;

  assign word_shifted = WordShiftedW'(out_s3 >>> FracW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_q <= '0;
    end else if (valid_s3) begin
      if (word_shifted > WordMax) begin
        ted_q <= WordMax[NNQ_TED_W-1:0];
      end else if (word_shifted < WordMin) begin
        ted_q <= WordMin[NNQ_TED_W-1:0];
      end else begin
        ted_q <= word_shifted[NNQ_TED_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control pipe
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_s1       <= 1'b0;
      en_s2       <= 1'b0;
      valid_s1    <= 1'b0;
      valid_s2    <= 1'b0;
      valid_s3    <= 1'b0;
      ted_valid_q <= 1'b0;
    end else begin
      en_s1       <= ted_en_i;
      en_s2       <= en_s1;
      valid_s1    <= valid_i;
      valid_s2    <= valid_s1;
      valid_s3    <= valid_s2;
      ted_valid_q <= valid_s3;
    end
  end

  assign ted_o       = ted_q;
  assign ted_valid_o = ted_valid_q;
  assign integ_o     = integ_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (INTEG_W >= FracW + NNQ_TED_W)
    else $fatal(1, "integrator of %0d bits cannot hold the scaled detector", INTEG_W);
  end

  // verilog_format: off
  a_integ_held : assert property (
    @(posedge clk) disable iff (!rst_n)
    !(valid_s1 && en_s1) |=> $stable(integ_q)
  );

  a_word_held_in_gaps : assert property (
    @(posedge clk) disable iff (!rst_n)
    !valid_s3 |=> $stable(ted_q)
  );

  a_open_loop_word_zero : assert property (
    @(posedge clk) disable iff (!rst_n)
    valid_s3 && !$past(en_s2) |=> ted_q == '0
  );
  // verilog_format: on
`endif

endmodule
