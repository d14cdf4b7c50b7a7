// =============================================================================
// nnq_prbs_limit_cover.sv : cover points of PRBS error counter saturation
// =============================================================================

module nnq_prbs_limit_cover
  import nnq_pkg::*;
#(
    parameter bit          EN_PRBS = 1'b1,
    parameter int unsigned COUNT_W = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NNQ_POLS-1:0] clear
);

  // An addition that carries out of the counter, from below the limit or
  // at it, and a clear of a full counter
  logic [NNQ_POLS-1:0] crossed;
  logic [NNQ_POLS-1:0] hold;
  logic [NNQ_POLS-1:0] clear_full;

  // The counter lives in the checker's generate block, which a build without
  // the checker does not have. The names are therefore reached upward from
  // inside a generate block of the same condition, where a bind port
  // expression would fail to elaborate in that build.
  if (EN_PRBS) begin : g_checker
    for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_pol
      logic update;
      logic carry;
      logic full;

      assign update          = nnq_prbs_check.g_checker.valid_s3 && !clear[pol];
      assign carry           = nnq_prbs_check.g_checker.g_state[pol].count_sum[COUNT_W];
      assign full            = nnq_prbs_check.g_checker.count_q[pol] == {COUNT_W{1'b1}};

      assign crossed[pol]    = update && carry && !full;
      assign hold[pol]       = update && carry && full;
      assign clear_full[pol] = clear[pol] && full;
    end
  end else begin : g_no_checker
    assign crossed    = '0;
    assign hold       = '0;
    assign clear_full = '0;
  end

  // One point per polarization, named because Verilator merges the points of
  // a generate loop
  c_limit_cross_x :
  cover property (@(posedge clk) disable iff (!rst_n) crossed[0]);
  c_limit_cross_y :
  cover property (@(posedge clk) disable iff (!rst_n) crossed[1]);
  c_limit_hold_x :
  cover property (@(posedge clk) disable iff (!rst_n) hold[0]);
  c_limit_hold_y :
  cover property (@(posedge clk) disable iff (!rst_n) hold[1]);
  c_limit_clear_x :
  cover property (@(posedge clk) disable iff (!rst_n) clear_full[0]);
  c_limit_clear_y :
  cover property (@(posedge clk) disable iff (!rst_n) clear_full[1]);

endmodule
