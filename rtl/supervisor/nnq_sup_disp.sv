// =============================================================================
// nnq_sup_disp.sv : dispersion ratio test of one output
// =============================================================================

module nnq_sup_disp #(
    parameter  int unsigned LIFT  = 19,
    localparam int unsigned MeanW = 32,
    localparam int unsigned T_W   = 8
) (
    input  logic             clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic             start_i,
    input  logic [MeanW-1:0] p_mean_i,
    input  logic [MeanW-1:0] q_mean_i,
    output logic [    T_W:0] count_o,
    output logic             busy_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  // count_o counts the thresholds t with t * p'^2 below the numerator
  // (q << LIFT) >> 2s, where p' = p >> s keeps 15 bits of p.
  localparam int unsigned KeepBits = 15;
  localparam int unsigned LengthW = $clog2(MeanW + 1);
  localparam int unsigned LiftedW = MeanW + LIFT;
  localparam int unsigned NumW = 40;
  localparam int unsigned DenW = 2 * KeepBits;
  localparam int unsigned StageCount = 3;

  // ---------------------------------------------------------------------------
  // Stage 1: shift of the power
  // ---------------------------------------------------------------------------

  logic [LengthW-1:0] length;
  logic [LengthW-1:0] shift;

  always_comb begin
    length = '0;
    for (int b = 0; b < MeanW; b++) begin
      if (p_mean_i[b]) begin
        length = LengthW'(b + 1);
      end
    end
    shift = (length > LengthW'(KeepBits)) ? length - LengthW'(KeepBits) : '0;
  end

  logic [  MeanW-1:0] p_q1;
  logic [  MeanW-1:0] q_q1;
  logic [LengthW-1:0] shift_q1;

  always_ff @(posedge clk) begin
    p_q1     <= p_mean_i;
    q_q1     <= q_mean_i;
    shift_q1 <= shift;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: shifted power and numerator
  // ---------------------------------------------------------------------------

  logic [LiftedW-1:0] lifted;

  assign lifted = (LiftedW'(q_q1) << LIFT) >> {shift_q1, 1'b0};

  logic [KeepBits-1:0] p_norm_q2;
  logic [    NumW-1:0] num_q2;

  always_ff @(posedge clk) begin
    p_norm_q2 <= KeepBits'(p_q1 >> shift_q1);
    num_q2    <= (lifted > LiftedW'({NumW{1'b1}})) ? '1 : NumW'(lifted);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: squared power
  // ---------------------------------------------------------------------------

  logic [DenW-1:0] den_q3;
  logic [NumW-1:0] num_q3;

  always_ff @(posedge clk) begin
    den_q3 <= p_norm_q2 * p_norm_q2;
    num_q3 <= num_q2;
  end

  logic [StageCount-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[StageCount-2:0], start_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold count
  // ---------------------------------------------------------------------------

  logic quot_busy;

  nnq_sup_quot #(
      .DIVIDEND_W(NumW),
      .DIVISOR_W (DenW),
      .STRICT    (1'b1)
  ) u_quot (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (stage_q[StageCount-1]),
      .dividend_i(num_q3),
      .divisor_i (den_q3),
      .count_o   (count_o),
      .busy_o    (quot_busy)
  );

  assign busy_o = (stage_q != '0) || quot_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (2 * (MeanW - KeepBits) <= LIFT + MeanW)
    else
      $fatal(1, "numerator shift of up to %0d bits exceeds %0d", 2 * (MeanW - KeepBits), LiftedW);
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !busy_o);
`endif

endmodule
