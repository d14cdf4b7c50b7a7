// =============================================================================
// nnq_cdc_output_cover.sv : cover points of output saturation counters
// =============================================================================

module nnq_cdc_output_cover
  import nnq_cdc_pkg::*;
#(
    parameter int unsigned COUNT_W = 8
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [NNQ_CDC_POLS-1:0][         COUNT_W-1:0] count,
    input logic [NNQ_CDC_POLS-1:0][NNQ_CDC_SATCNT_W-1:0] counter,
    input logic [NNQ_CDC_POLS-1:0]                       clear
);

  localparam int unsigned CounterW = NNQ_CDC_SATCNT_W;

  logic [NNQ_CDC_POLS-1:0] adding;
  logic [NNQ_CDC_POLS-1:0] meets_clear;
  logic [NNQ_CDC_POLS-1:0] over;

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
    logic [CounterW:0] total;

    assign total            = {1'b0, counter[pol]} + (CounterW + 1)'(count[pol]);
    assign adding[pol]      = count[pol] != '0;
    assign meets_clear[pol] = adding[pol] && clear[pol];
    assign over[pol]        = adding[pol] && !clear[pol] && total[CounterW];
  end

  // One point per polarization, named because Verilator merges the points of
  // a generate loop
  c_sat_x :
  cover property (@(posedge clk) disable iff (!rst_n) adding[NNQ_CDC_POL_X]);
  c_sat_y :
  cover property (@(posedge clk) disable iff (!rst_n) adding[NNQ_CDC_POL_Y]);
  c_sat_clear_meets_add_x :
  cover property (@(posedge clk) disable iff (!rst_n) meets_clear[NNQ_CDC_POL_X]);
  c_sat_clear_meets_add_y :
  cover property (@(posedge clk) disable iff (!rst_n) meets_clear[NNQ_CDC_POL_Y]);
  c_sat_limit_x :
  cover property (@(posedge clk) disable iff (!rst_n) over[NNQ_CDC_POL_X]);
  c_sat_limit_y :
  cover property (@(posedge clk) disable iff (!rst_n) over[NNQ_CDC_POL_Y]);

endmodule
