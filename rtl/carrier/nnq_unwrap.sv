// =============================================================================
// nnq_unwrap.sv : sub-block phase unwrap for one polarization
// =============================================================================

module nnq_unwrap
  import nnq_pkg::*;
#(
    parameter  int unsigned NUM_SUB = 6,
    localparam int unsigned THETA_W = NNQ_PH_W - 2
) (
    input  logic                             clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                             valid_i,
    input  logic                             restart_i,
    input  logic [NUM_SUB-1:0][ THETA_W-1:0] theta_i,
    output logic [NUM_SUB-1:0][NNQ_PH_W-1:0] psi_o
);

  // The unwrapped phase differs from the estimate by whole quarter turns, so
  // it is carried as the estimate plus a quarter-turn count modulo 4. Each
  // difference contributes -1, 0 or +1 quarter, and only the count closes a
  // loop from one beat to the next.
  localparam int unsigned QuarterW = NNQ_PH_W - THETA_W;
  localparam int HalfRange = 2 ** (THETA_W - 1);

  typedef logic signed [THETA_W-1:0] theta_t;
  typedef logic [QuarterW-1:0] quarter_t;

  function automatic quarter_t wrap_correction(theta_t current, theta_t previous);
    int diff;
    diff = int'(current) - int'(previous);
    if (diff >= HalfRange) begin
      return quarter_t'(-1);
    end else if (diff < -HalfRange) begin
      return quarter_t'(1);
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Differences within the beat
  // ---------------------------------------------------------------------------

  logic                   valid_q;
  theta_t   [NUM_SUB-1:0] theta_q;
  quarter_t [NUM_SUB-1:0] prefix_d;
  quarter_t [NUM_SUB-1:0] prefix_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // Correction prefix sums
  always_comb begin
    quarter_t running;
    running     = '0;
    prefix_d[0] = '0;
    for (int s = 1; s < NUM_SUB; s++) begin
      running     = running + wrap_correction(theta_i[s], theta_i[s-1]);
      prefix_d[s] = running;
    end
  end

  always_ff @(posedge clk) begin
    prefix_q <= prefix_d;
    theta_q  <= theta_i;
  end

  // ---------------------------------------------------------------------------
  // Link to the previous beat
  // ---------------------------------------------------------------------------

  theta_t                               last_theta_q;
  quarter_t                             turns_q;
  quarter_t                             link;
  quarter_t [NUM_SUB-1:0]               quarter;
  logic     [NUM_SUB-1:0][NNQ_PH_W-1:0] psi_q;

  assign link = turns_q + wrap_correction(theta_q[0], last_theta_q);

  always_comb begin
    for (int s = 0; s < NUM_SUB; s++) begin
      quarter[s] = link + prefix_q[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turns_q      <= '0;
      last_theta_q <= '0;
    end else if (restart_i) begin
      turns_q      <= '0;
      last_theta_q <= '0;
    end else if (valid_q) begin
      turns_q      <= quarter[NUM_SUB-1];
      last_theta_q <= theta_q[NUM_SUB-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUB; s++) begin
      psi_q[s] <= {{QuarterW{theta_q[s][THETA_W-1]}} + quarter[s], theta_q[s]};
    end
  end

  assign psi_o = psi_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  a_state_holds : assert property (
    @(posedge clk) disable iff (!rst_n)
    !valid_q && !restart_i |=> $stable(turns_q) && $stable(last_theta_q)
  );

  a_state_cleared : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_i |=> turns_q == '0 && last_theta_q == '0
  );

  // Neighbouring unwrapped phases differ by less than an eighth of a turn
  for (genvar s = 1; s < NUM_SUB; s++) begin : g_check
    logic signed [NNQ_PH_W-1:0] step;

    assign step = psi_q[s] - psi_q[s-1];

    a_step_bounded : assert property (
      @(posedge clk) disable iff (!rst_n)
      $past(valid_q) |-> int'(step) >= -HalfRange && int'(step) < HalfRange
    );
  end
  // verilog_format: on
`endif

endmodule
