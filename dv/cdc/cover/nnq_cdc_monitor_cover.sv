// =============================================================================
// nnq_cdc_monitor_cover.sv : cover points of monitor windows and limits
// =============================================================================

module nnq_cdc_monitor_cover
  import nnq_cdc_pkg::*;
#(
    parameter int unsigned TONE_W = 37
) (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic done,

    // Block at the window decision
    input logic                       block_valid,
    input logic                       block_restart,
    input logic                       block_enable,
    input logic [NNQ_CDC_STAMP_W-1:0] block_stamp,
    input logic                       window_open,
    input logic [NNQ_CDC_STAMP_W-1:0] window_stamp,

    // Block tone C, complete in the cycle after the odd half's groups
    input logic                                     tone_last,
    input logic [NNQ_CDC_POLS-1:0][1:0][TONE_W-1:0] tone,

    // Accumulator
    input logic                                             accumulate,
    input logic                                             keep,
    input logic [NNQ_CDC_POLS-1:0][  NNQ_CDC_MON_ACC_W-1:0] acc,
    input logic [NNQ_CDC_POLS-1:0][2*NNQ_CDC_MON_SUM_W-1:0] energy
);

  localparam int unsigned AccW = NNQ_CDC_MON_ACC_W;
  localparam int unsigned ResultLag = NNQ_CDC_LAT_MON;

  // ---------------------------------------------------------------------------
  // Window ends
  // ---------------------------------------------------------------------------

  // A write in cycle X leaves the window of the blocks with m <= X complete,
  // and their result follows at m + ResultLag
  logic [ResultLag-1:0] restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= '0;
    end else begin
      restart_q <= {restart_q[ResultLag-2:0], restart};
    end
  end

  c_window_ended_by_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      block_valid && block_enable && window_open && !block_restart && block_stamp != window_stamp);
  c_window_ended_by_settings :
  cover property (@(posedge clk) disable iff (!rst_n) block_valid && window_open && block_restart);
  c_monitor_result :
  cover property (@(posedge clk) disable iff (!rst_n) done);
  c_result_after_settings :
  cover property (@(posedge clk) disable iff (!rst_n) done && restart_q != '0);

  // ---------------------------------------------------------------------------
  // Tone saturation
  // ---------------------------------------------------------------------------

  localparam int unsigned SumW = NNQ_CDC_MON_SUM_W;
  localparam int unsigned ShiftW = TONE_W - NNQ_CDC_MON_SUM_SHIFT;

  localparam logic signed [ShiftW-1:0] SumMax = ShiftW'((1 << (SumW - 1)) - 1);
  localparam logic signed [ShiftW-1:0] SumMin = -SumMax - ShiftW'(1);

  logic                    tone_ready_q;
  logic [NNQ_CDC_POLS-1:0] clipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_ready_q <= 1'b0;
    end else begin
      tone_ready_q <= tone_last;
    end
  end

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_tone
    logic signed [ShiftW-1:0] shifted[2];

    for (genvar part = 0; part < 2; part++) begin : g_part
      assign shifted[part] = ShiftW'($signed(tone[pol][part]) >>> NNQ_CDC_MON_SUM_SHIFT);
    end

    assign clipped[pol] = tone_ready_q && (shifted[0] > SumMax || shifted[0] < SumMin
        || shifted[1] > SumMax || shifted[1] < SumMin);
  end

  c_tone_sat_x :
  cover property (@(posedge clk) disable iff (!rst_n) clipped[NNQ_CDC_POL_X]);
  c_tone_sat_y :
  cover property (@(posedge clk) disable iff (!rst_n) clipped[NNQ_CDC_POL_Y]);

  // ---------------------------------------------------------------------------
  // Accumulator limit
  // ---------------------------------------------------------------------------

  logic [NNQ_CDC_POLS-1:0] over;

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
    logic [AccW:0] total;

    assign total     = (keep ? {1'b0, acc[pol]} : '0) + (AccW + 1)'(energy[pol]);
    assign over[pol] = accumulate && total[AccW];
  end

  c_acc_limit_x :
  cover property (@(posedge clk) disable iff (!rst_n) over[NNQ_CDC_POL_X]);
  c_acc_limit_y :
  cover property (@(posedge clk) disable iff (!rst_n) over[NNQ_CDC_POL_Y]);

endmodule
