// =============================================================================
// nnq_sup_quot.sv : threshold count of a ratio test
// =============================================================================

module nnq_sup_quot #(
    parameter  int unsigned DIVIDEND_W = 40,
    parameter  int unsigned DIVISOR_W  = 32,
    parameter  bit          STRICT     = 1'b1,
    localparam int unsigned T_W        = 8
) (
    input  logic                  clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    output logic [         T_W:0] count_o,
    output logic                  busy_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  // count_o is the number of thresholds t in 0 to 2^T_W - 1 with t * divisor
  // below the dividend (at or below it when STRICT is 0). A test against t is
  // then a compare of t with the count, which the decision cycle can afford.
  localparam int unsigned TopW = DIVIDEND_W - T_W;
  localparam int unsigned StepW = $clog2(T_W + 1);

  typedef logic [DIVISOR_W-1:0] rem_t;

  // ---------------------------------------------------------------------------
  // Long division, one quotient bit a cycle
  // ---------------------------------------------------------------------------

  logic [   TopW-1:0] top;
  logic [  StepW-1:0] step_q;
  logic               sat_q;
  logic               nonzero_q;
  rem_t               rem_q;
  rem_t               divisor_q;
  logic [    T_W-1:0] low_q;
  logic [    T_W-1:0] quot_q;
  logic [DIVISOR_W:0] shifted;
  logic [DIVISOR_W:0] trial;

  assign top     = dividend_i[DIVIDEND_W-1:T_W];
  assign shifted = {rem_q, low_q[T_W-1]};
  assign trial   = shifted - (DIVISOR_W + 1)'(divisor_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (start_i) begin
      step_q <= StepW'(T_W);
    end else if (step_q != '0) begin
      step_q <= step_q - 1'b1;
    end
  end

  // A quotient of 2^T_W or more, or a zero divisor, saturates the count
  always_ff @(posedge clk) begin
    if (start_i) begin
      sat_q     <= (DIVISOR_W + TopW)'(top) >= (DIVISOR_W + TopW)'(divisor_i);
      nonzero_q <= dividend_i != '0;
      rem_q     <= rem_t'(top);
      divisor_q <= divisor_i;
      low_q     <= dividend_i[T_W-1:0];
      quot_q    <= '0;
    end else if (step_q != '0) begin
      rem_q  <= trial[DIVISOR_W] ? rem_t'(shifted) : rem_t'(trial);
      quot_q <= {quot_q[T_W-2:0], !trial[DIVISOR_W]};
      low_q  <= low_q << 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Count
  // ---------------------------------------------------------------------------

  always_comb begin
    if (STRICT) begin
      if (sat_q) begin
        count_o = nonzero_q ? (T_W + 1)'(1 << T_W) : '0;
      end else begin
        count_o = (T_W + 1)'(quot_q) + (T_W + 1)'(rem_q != '0);
      end
    end else begin
      count_o = sat_q ? (T_W + 1)'(1 << T_W) : (T_W + 1)'(quot_q) + 1'b1;
    end
  end

  assign busy_o = step_q != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (DIVIDEND_W > T_W)
    else $fatal(1, "dividend of %0d bits has no bits above the threshold", DIVIDEND_W);
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !busy_o);

  a_remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) busy_o && !sat_q |-> rem_q < divisor_q);
`endif

endmodule
