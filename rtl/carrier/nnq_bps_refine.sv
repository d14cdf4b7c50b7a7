// =============================================================================
// nnq_bps_refine.sv : fine angle step of the phase search
// =============================================================================

module nnq_bps_refine
  import nnq_pkg::*;
#(
    parameter  int unsigned IN_W    = 17,
    localparam int unsigned THETA_W = NNQ_PH_W - 2
) (
    input  logic                      clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                      rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic signed [   IN_W-1:0] re_i,
    input  logic signed [   IN_W-1:0] im_i,
    input  logic        [THETA_W-1:0] start_i,
    output logic        [THETA_W-1:0] theta_o
);

  localparam int unsigned First = 3;
  localparam int unsigned Steps = 6;
  localparam int unsigned WorkW = IN_W + 2;

  typedef logic signed [WorkW-1:0] work_t;
  typedef logic [THETA_W-1:0] angle_t;

  // round(2^16 atan(2^-i) / (2 pi)) for i = 3 to 8
  localparam angle_t AtanStep[Steps] = '{
      angle_t'(1297),
      angle_t'(651),
      angle_t'(326),
      angle_t'(163),
      angle_t'(81),
      angle_t'(41)
  };

  // ---------------------------------------------------------------------------
  // Iterations
  // ---------------------------------------------------------------------------

  // Stage k holds iteration First + k. There is no half-plane fold, and an
  // iteration whose v is zero leaves x, v and the angle as they are, so an
  // empty window keeps the test phase.
  work_t  x_q     [Steps];
  work_t  v_q     [Steps];
  angle_t angle_q [Steps];
  work_t  x_in    [Steps];
  work_t  v_in    [Steps];
  angle_t angle_in[Steps];

  always_comb begin
    x_in[0]     = WorkW'(re_i);
    v_in[0]     = WorkW'(im_i);
    angle_in[0] = start_i;
    for (int k = 1; k < Steps; k++) begin
      x_in[k]     = x_q[k-1];
      v_in[k]     = v_q[k-1];
      angle_in[k] = angle_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Steps; k++) begin
      if (v_in[k] > 0) begin
        x_q[k]     <= x_in[k] + (v_in[k] >>> (First + k));
        v_q[k]     <= v_in[k] - (x_in[k] >>> (First + k));
        angle_q[k] <= angle_in[k] + AtanStep[k];
      end else if (v_in[k] < 0) begin
        x_q[k]     <= x_in[k] - (v_in[k] >>> (First + k));
        v_q[k]     <= v_in[k] + (x_in[k] >>> (First + k));
        angle_q[k] <= angle_in[k] - AtanStep[k];
      end else begin
        x_q[k]     <= x_in[k];
        v_q[k]     <= v_in[k];
        angle_q[k] <= angle_in[k];
      end
    end
  end

  assign theta_o = angle_q[Steps-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  // Checked without a reset, since the refinement holds no control state
  a_theta_known : assert property (
    @(posedge clk)
    !$isunknown({re_i, im_i, start_i}) |-> ##Steps !$isunknown(theta_o)
  );

  // The correction stays within the sum of the six steps, taken as a
  // difference of quarter angles once the stages hold values from after reset
  localparam int unsigned AgeW = $clog2(Steps + 1);

  logic        [   AgeW-1:0] age_q;
  angle_t                     start_q   [Steps];
  logic                       known_q   [Steps];
  logic signed [THETA_W-1:0]  correction;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != AgeW'(Steps)) begin
      age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    start_q[0] <= start_i;
    known_q[0] <= !$isunknown({re_i, im_i, start_i});
    for (int k = 1; k < Steps; k++) begin
      start_q[k] <= start_q[k-1];
      known_q[k] <= known_q[k-1];
    end
  end

  assign correction = theta_o - start_q[Steps-1];

  a_correction_bounded : assert property (
    @(posedge clk) disable iff (!rst_n)
    age_q == AgeW'(Steps) && known_q[Steps-1] |-> correction >= -2559 && correction <= 2559
  );
  // verilog_format: on
`else
  logic unused_rst_n;

  assign unused_rst_n = rst_n;
`endif

endmodule
