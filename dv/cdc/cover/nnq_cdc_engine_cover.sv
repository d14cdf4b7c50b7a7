// =============================================================================
// nnq_cdc_engine_cover.sv : cover points of commits in each engine state
// =============================================================================

module nnq_cdc_engine_cover (
    input logic clk,
    input logic rst_n,
    input logic commit,
    input logic busy,
    input logic write,
    input logic done
);

  // A commit into a run restarts it, so every state but idle is a restart
  c_commit_idle :
  cover property (@(posedge clk) disable iff (!rst_n) commit && !busy);
  c_commit_before_write :
  cover property (@(posedge clk) disable iff (!rst_n) commit && busy && !write);
  c_commit_writing :
  cover property (@(posedge clk) disable iff (!rst_n) commit && write && !done);
  c_commit_last_write :
  cover property (@(posedge clk) disable iff (!rst_n) commit && done);
  c_engine_done :
  cover property (@(posedge clk) disable iff (!rst_n) done);

endmodule
