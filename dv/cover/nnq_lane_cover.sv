// =============================================================================
// nnq_lane_cover.sv : cover points of DC and gain accumulator limits
// =============================================================================

module nnq_lane_cover (
    input logic clk,
    input logic rst_n,
    input logic dc_high,
    input logic dc_low,
    input logic agc_high,
    input logic agc_low
);

  c_dc_high :
  cover property (@(posedge clk) disable iff (!rst_n) dc_high);
  c_dc_low :
  cover property (@(posedge clk) disable iff (!rst_n) dc_low);
  c_agc_high :
  cover property (@(posedge clk) disable iff (!rst_n) agc_high);
  c_agc_low :
  cover property (@(posedge clk) disable iff (!rst_n) agc_low);

endmodule
