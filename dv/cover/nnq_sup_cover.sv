// =============================================================================
// nnq_sup_cover.sv : cover points of supervisor actions meeting commands
// =============================================================================

module nnq_sup_cover
  import nnq_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input nnq_sup_state_e requested,
    input logic           load_req,
    input logic           sw_restart
);

  // The requested action is the one decided, before a command overrides it
  c_load_at_restart :
  cover property (@(posedge clk) disable iff (!rst_n) requested == NNQ_SUP_RESTART && load_req);
  c_load_at_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) requested == NNQ_SUP_REBUILD && load_req);
  c_load_at_recenter :
  cover property (@(posedge clk) disable iff (!rst_n) requested == NNQ_SUP_RECENTER && load_req);
  c_sw_restart_at_restart :
  cover property (@(posedge clk) disable iff (!rst_n) requested == NNQ_SUP_RESTART && sw_restart);
  c_sw_restart_at_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) requested == NNQ_SUP_REBUILD && sw_restart);
  c_sw_restart_at_recenter :
  cover property (@(posedge clk) disable iff (!rst_n) requested == NNQ_SUP_RECENTER && sw_restart);

endmodule
