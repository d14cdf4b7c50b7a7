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
    input logic           sw_restart,
    input logic           good_count,
    input logic           recenter,
    input logic           lock_shown,

    // Decision of a window and its conditions other than the decision error
    input logic decide,
    input logic lock,
    input logic recovery,
    input logic good_on_grid,
    input logic bad_on_grid,
    input logic off_grid,
    input logic off_grid_keep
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

  // A command clears a good count that selects the 16QAM error
  c_load_at_good_count :
  cover property (@(posedge clk) disable iff (!rst_n) good_count && !lock && load_req);
  c_sw_restart_at_good_count :
  cover property (@(posedge clk) disable iff (!rst_n) good_count && !lock && sw_restart);

  // A re-center made in ACQUIRE keeps a good count, and one whose decision
  // reached LOCK_COUNT shows lock newly set in its own cycle
  c_recenter_at_good_count :
  cover property (@(posedge clk) disable iff (!rst_n) recenter && !lock && good_count);
  c_recenter_enters_track :
  cover property (@(posedge clk) disable iff (!rst_n) recenter && lock && !lock_shown);

  // The decision error test alone keeps a window from counting toward lock
  // in ACQUIRE, or alone decides it in TRACK
  logic settled;

  assign settled = decide && !recovery;

  c_off_grid_acquire :
  cover property (
    @(posedge clk) disable iff (!rst_n)
    settled && !lock && good_on_grid && off_grid && !off_grid_keep
  );
  c_off_grid_keep_acquire :
  cover property (
    @(posedge clk) disable iff (!rst_n)
    settled && !lock && good_on_grid && off_grid_keep
  );
  c_off_grid_track :
  cover property (
    @(posedge clk) disable iff (!rst_n)
    settled && lock && !bad_on_grid && off_grid && !off_grid_keep
  );
  c_off_grid_keep_track :
  cover property (
    @(posedge clk) disable iff (!rst_n)
    settled && lock && !bad_on_grid && off_grid_keep
  );

endmodule
