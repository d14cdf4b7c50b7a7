// =============================================================================
// nnq_tap_cover.sv : cover points of tap accumulator saturation
// =============================================================================

module nnq_tap_cover
  import nnq_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           grad_we,
    input logic                                                           action,
    input logic signed [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] acc_re,
    input logic signed [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] acc_im
);

  localparam logic signed [NNQ_ACC_W-1:0] AccMax = {1'b0, {(NNQ_ACC_W - 1) {1'b1}}};
  localparam logic signed [NNQ_ACC_W-1:0] AccMin = {1'b1, {(NNQ_ACC_W - 1) {1'b0}}};

  // A gradient update landed in the previous clock
  logic landed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= 1'b0;
    end else begin
      landed_q <= grad_we && !action;
    end
  end

  // One point per filter and limit, named because Verilator merges the
  // points of a generate loop
  logic [NNQ_FILTERS-1:0] high;
  logic [NNQ_FILTERS-1:0] low;

  always_comb begin
    high = '0;
    low  = '0;
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        high[f] |= acc_re[f][k] == AccMax || acc_im[f][k] == AccMax;
        low[f] |= acc_re[f][k] == AccMin || acc_im[f][k] == AccMin;
      end
    end
  end

  c_acc_xx_high :
  cover property (@(posedge clk) disable iff (!rst_n) landed_q && high[NNQ_W_XX]);
  c_acc_xx_low :
  cover property (@(posedge clk) disable iff (!rst_n) landed_q && low[NNQ_W_XX]);
  c_acc_xy_high :
  cover property (@(posedge clk) disable iff (!rst_n) landed_q && high[NNQ_W_XY]);
  c_acc_xy_low :
  cover property (@(posedge clk) disable iff (!rst_n) landed_q && low[NNQ_W_XY]);
  c_acc_yx_high :
  cover property (@(posedge clk) disable iff (!rst_n) landed_q && high[NNQ_W_YX]);
  c_acc_yx_low :
  cover property (@(posedge clk) disable iff (!rst_n) landed_q && low[NNQ_W_YX]);
  c_acc_yy_high :
  cover property (@(posedge clk) disable iff (!rst_n) landed_q && high[NNQ_W_YY]);
  c_acc_yy_low :
  cover property (@(posedge clk) disable iff (!rst_n) landed_q && low[NNQ_W_YY]);

endmodule
