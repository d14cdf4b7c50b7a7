// =============================================================================
// nnq_phase_bps.sv : 16QAM blind phase search over a window
// =============================================================================

module nnq_phase_bps
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    parameter  int unsigned LATENCY = 20,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned NUM_SUB = P / CFG.SUBBLOCK,
    localparam int unsigned THETA_W = NNQ_PH_W - 2,
    localparam int unsigned SCALE_W = 8
) (
    input  logic                              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_y_t [      P-1:0]              y_i,
    input  logic                              valid_i,
    input  logic                              first_i,
    input  logic                              restart_i,
    input  logic   [SCALE_W-1:0]              scale_i,
    output logic   [NUM_SUB-1:0][THETA_W-1:0] theta_o
);

  localparam int unsigned B = CFG.SUBBLOCK;
  localparam int unsigned Tests = 16;
  localparam int unsigned CostW = 2 * (NNQ_Y_W + 1) + $clog2(2 * B);
  localparam int unsigned CorrW = NNQ_Y_W + 2 + $clog2(2 * B);

  // Four groups keep each cost slice of the layout build small enough to be
  // laid out alone.
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupTests = Tests / Groups;

  typedef logic [NUM_SUB-1:0][GroupTests-1:0][CostW-1:0] group_cost_t;
  typedef logic [NUM_SUB-1:0][Tests-1:0][CostW-1:0] beat_cost_t;
  typedef logic [NUM_SUB-1:0][GroupTests-1:0][CorrW-1:0] group_corr_t;
  typedef logic [NUM_SUB-1:0][Tests-1:0][CorrW-1:0] beat_corr_t;

  // ---------------------------------------------------------------------------
  // Constellation scale
  // ---------------------------------------------------------------------------

  logic [SCALE_W-1:0] scale_q;
  logic [SCALE_W+1:0] scale3_q;

  always_ff @(posedge clk) begin
    scale_q  <= scale_i;
    scale3_q <= (SCALE_W + 2)'(scale_i) + ((SCALE_W + 2)'(scale_i) << 1);
  end

  // ---------------------------------------------------------------------------
  // Cost slices
  // ---------------------------------------------------------------------------

  group_cost_t [Groups-1:0] group_cost;
  group_corr_t [Groups-1:0] group_corr_re;
  group_corr_t [Groups-1:0] group_corr_im;
  beat_cost_t               beat_cost;
  beat_corr_t               beat_corr_re;
  beat_corr_t               beat_corr_im;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    nnq_bps_cost #(
        .CFG  (CFG),
        .FIRST(g * GroupTests),
        .TESTS(GroupTests)
    ) u_cost (
        .clk      (clk),
        .y_i      (y_i),
        .scale_i  (scale_q),
        .scale3_i (scale3_q),
        .cost_o   (group_cost[g]),
        .corr_re_o(group_corr_re[g]),
        .corr_im_o(group_corr_im[g])
    );
  end

  always_comb begin
    for (int s = 0; s < NUM_SUB; s++) begin
      for (int g = 0; g < Groups; g++) begin
        for (int i = 0; i < GroupTests; i++) begin
          beat_cost[s][g*GroupTests+i]    = group_cost[g][s][i];
          beat_corr_re[s][g*GroupTests+i] = group_corr_re[g][s][i];
          beat_corr_im[s][g*GroupTests+i] = group_corr_im[g][s][i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window search
  // ---------------------------------------------------------------------------

  nnq_bps_search #(
      .CFG    (CFG),
      .LATENCY(LATENCY)
  ) u_search (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_i  (valid_i),
      .first_i  (first_i),
      .restart_i(restart_i),
      .cost_i   (beat_cost),
      .corr_re_i(beat_corr_re),
      .corr_im_i(beat_corr_im),
      .theta_o  (theta_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (Tests % Groups == 0)
    else $fatal(1, "%0d test phases do not split into %0d groups", Tests, Groups);
  end

  a_theta_known : assert property (
    @(posedge clk) disable iff (!rst_n)
    !$isunknown({y_i, scale_i}) |-> ##LATENCY !$isunknown(theta_o)
  );
  // verilog_format: on
`endif

endmodule
