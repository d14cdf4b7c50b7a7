// =============================================================================
// nnq_prbs_cover.sv : cover points of the PRBS polynomials
// =============================================================================

module nnq_prbs_cover
  import nnq_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] poly,
    input logic [NNQ_POLS-1:0] sync
);

  c_sync_prbs7 :
  cover property (@(posedge clk) disable iff (!rst_n) |sync && poly == 2'd0);
  c_sync_prbs15 :
  cover property (@(posedge clk) disable iff (!rst_n) |sync && poly == 2'd1);
  c_sync_prbs23 :
  cover property (@(posedge clk) disable iff (!rst_n) |sync && poly == 2'd2);
  c_sync_prbs31 :
  cover property (@(posedge clk) disable iff (!rst_n) |sync && poly == 2'd3);

endmodule
