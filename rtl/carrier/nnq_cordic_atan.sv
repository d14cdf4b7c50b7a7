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

  // A stage holds only the bits that can change. The folded x fits IN_W
  // bits, and an angle is zero below the lowest set bit of the steps taken so
  // far. Flops of constant bits would be removed by synthesis, and under the
  // reset state the equivalence checker then finds no partner for the
  // reference's own.
  function automatic int unsigned angle_low(int unsigned stage);
    int unsigned low;
    low = NNQ_PH_W - 1;
    for (int unsigned i = 0; i < stage; i++) begin
      for (int unsigned b = 0; b < NNQ_PH_W; b++) begin
        if (AtanStep[i][b] && b < low) begin
          low = b;
        end
      end
    end
    return low;
  endfunction

  for (genvar k = 0; k <= Iterations; k++) begin : g_stage
    localparam int unsigned AngleLow = angle_low(k);
    localparam int unsigned XW = k == 0 ? IN_W : WorkW;

    logic [NNQ_PH_W-1:AngleLow] angle_bits_q;

    if (RESET_STATE) begin : g_reset
      // Reset to the state left by a zero input, so the output after reset is
      // the angle of zero however few clocks the reset lasted
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          angle_bits_q <= '0;
        end else begin
          angle_bits_q <= angle_d[k][NNQ_PH_W-1:AngleLow];
        end
      end
    end else begin : g_plain
      always_ff @(posedge clk) begin
        angle_bits_q <= angle_d[k][NNQ_PH_W-1:AngleLow];
      end
    end

    assign angle_q[k] = angle_t'(angle_bits_q) << AngleLow;

    if (k < Iterations) begin : g_rotate
      logic  [XW-1:0] x_bits_q;
      work_t          v_bits_q;
      logic           zero_bit_q;

      if (RESET_STATE) begin : g_reset
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            x_bits_q   <= '0;
            v_bits_q   <= '0;
            zero_bit_q <= 1'b1;
          end else begin
            x_bits_q   <= x_d[k][XW-1:0];
            v_bits_q   <= v_d[k];
            zero_bit_q <= zero_d[k];
          end
        end
      end else begin : g_plain
        always_ff @(posedge clk) begin
          x_bits_q   <= x_d[k][XW-1:0];
          v_bits_q   <= v_d[k];
          zero_bit_q <= zero_d[k];
        end
      end

      assign x_q[k]    = WorkW'(x_bits_q);
      assign v_q[k]    = v_bits_q;
      assign zero_q[k] = zero_bit_q;
    end
  end

  if (!RESET_STATE) begin : g_no_reset
    logic unused_rst_n;

    assign unused_rst_n = rst_n;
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
