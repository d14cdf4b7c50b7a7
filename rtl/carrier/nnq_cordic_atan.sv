// =============================================================================
// nnq_cordic_atan.sv : pipelined CORDIC angle of a complex value
// =============================================================================

module nnq_cordic_atan
  import nnq_pkg::*;
#(
    parameter int unsigned IN_W        = 24,
    parameter bit          RESET_STATE = 1'b0
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic signed [    IN_W-1:0] re_i,
    input  logic signed [    IN_W-1:0] im_i,
    output logic        [NNQ_PH_W-1:0] angle_o
);

  localparam int unsigned Iterations = NNQ_CORDIC_IT;
  localparam int unsigned WorkW = IN_W + 2;

  typedef logic signed [WorkW-1:0] work_t;
  typedef logic [NNQ_PH_W-1:0] angle_t;

  localparam angle_t HalfTurn = angle_t'(1) << (NNQ_PH_W - 1);
  localparam int unsigned LowW = WorkW / 2;
  localparam int unsigned HighW = WorkW - LowW;

  // Carry-select add. The upper half is formed for both carries and picked
  // by the carry out of the lower half, which halves the carry chain of the
  // widest stages.
  function automatic work_t add_select(work_t a, work_t b, logic carry_in);
    logic [LowW:0] low;
    logic [HighW-1:0] high0;
    logic [HighW-1:0] high1;
    low   = {1'b0, a[LowW-1:0]} + {1'b0, b[LowW-1:0]} + (LowW + 1)'(carry_in);
    high0 = a[WorkW-1:LowW] + b[WorkW-1:LowW];
    high1 = a[WorkW-1:LowW] + b[WorkW-1:LowW] + 1'b1;
    return {low[LowW] ? high1 : high0, low[LowW-1:0]};
  endfunction

  // round(2^16 atan(2^-i) / (2 pi))
  localparam angle_t AtanStep[Iterations] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  // ---------------------------------------------------------------------------
  // Stage logic
  // ---------------------------------------------------------------------------

  // Stage 0 is the half-plane fold, stage k + 1 holds iteration k. The
  // iterations would give a zero input an angle of about 0.28 turn, so a zero
  // flag travels alongside and forces the result to 0.
  work_t  x_q    [  Iterations];
  work_t  v_q    [  Iterations];
  angle_t angle_q[Iterations+1];
  logic   zero_q [  Iterations];
  work_t  x_d    [  Iterations];
  work_t  v_d    [  Iterations];
  angle_t angle_d[Iterations+1];
  logic   zero_d [  Iterations];

  always_comb begin
    // Fold into the right half-plane
    zero_d[0] = re_i == '0 && im_i == '0;
    if (re_i < 0) begin
      x_d[0]     = -WorkW'(re_i);
      v_d[0]     = -WorkW'(im_i);
      angle_d[0] = HalfTurn;
    end else begin
      x_d[0]     = WorkW'(re_i);
      v_d[0]     = WorkW'(im_i);
      angle_d[0] = '0;
    end

    // Micro-rotations
    for (int i = 0; i < Iterations; i++) begin
      if (v_q[i] >= 0) begin
        angle_d[i+1] = angle_q[i] + AtanStep[i];
        if (i + 1 < Iterations) begin
          x_d[i+1] = add_select(x_q[i], v_q[i] >>> i, 1'b0);
          v_d[i+1] = add_select(v_q[i], ~(x_q[i] >>> i), 1'b1);
        end
      end else begin
        angle_d[i+1] = angle_q[i] - AtanStep[i];
        if (i + 1 < Iterations) begin
          x_d[i+1] = add_select(x_q[i], ~(v_q[i] >>> i), 1'b1);
          v_d[i+1] = add_select(v_q[i], x_q[i] >>> i, 1'b0);
        end
      end
      if (i + 1 < Iterations) begin
        zero_d[i+1] = zero_q[i];
      end
    end

    // Zero input
    if (zero_q[Iterations-1]) begin
      angle_d[Iterations] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  if (RESET_STATE) begin : g_reset
    // Reset to the state left by a zero input, so the output after reset is
    // the angle of zero however few clocks the reset lasted
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < Iterations; k++) begin
          x_q[k]    <= '0;
          v_q[k]    <= '0;
          zero_q[k] <= 1'b1;
        end
        for (int k = 0; k <= Iterations; k++) begin
          angle_q[k] <= '0;
        end
      end else begin
        x_q     <= x_d;
        v_q     <= v_d;
        angle_q <= angle_d;
        zero_q  <= zero_d;
      end
    end
  end else begin : g_plain
    logic unused_rst_n;

    assign unused_rst_n = rst_n;

    always_ff @(posedge clk) begin
      x_q     <= x_d;
      v_q     <= v_d;
      angle_q <= angle_d;
      zero_q  <= zero_d;
    end
  end

  assign angle_o = angle_q[Iterations];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (Iterations == 14)
    else $fatal(1, "CORDIC step table holds 14 iterations, not %0d", Iterations);
  end

  // Stages hold arbitrary values until the first inputs have passed through
  localparam int unsigned AgeW = $clog2(Iterations + 2);

  logic [AgeW-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q <= AgeW'(Iterations)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // The fold and the micro-rotations keep x positive, and a sign change
  // would mean the working width overflowed
  for (genvar k = 0; k < Iterations; k++) begin : g_check
    a_x_positive : assert property (
      @(posedge clk) disable iff (!rst_n)
      age_q > AgeW'(Iterations) |-> !x_q[k][WorkW-1]
    );
  end
  // verilog_format: on
`endif

endmodule
