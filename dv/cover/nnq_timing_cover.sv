// =============================================================================
// nnq_timing_cover.sv : cover points of timing integrator saturation
// =============================================================================

module nnq_timing_cover (
    input logic clk,
    input logic rst_n,
    input logic update,
    input logic over,
    input logic negative
);

  c_integ_high :
  cover property (@(posedge clk) disable iff (!rst_n) update && over && !negative);
  c_integ_low :
  cover property (@(posedge clk) disable iff (!rst_n) update && over && negative);

endmodule
