// =============================================================================
// nnq_ingest.sv : ingest unit with skew set control
// =============================================================================

module nnq_ingest
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    parameter type adc_beat_t = struct packed {
      logic                                                        valid;
      logic [NNQ_LANES-1:0][2*CFG.SYMS_PER_CLK-1:0][NNQ_ADC_W-1:0] lanes;
    },
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned S = 2 * P
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input adc_beat_t adc_i,
    // Beats are dropped until this is set after the reset release
    input logic      ready_i,

    // verilator lint_off UNUSEDSIGNAL
    // Only the format, gradient positions and ingest fields are read here
    input nnq_rcfg_t rcfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic      cfg_activated_i,

    output logic     [NNQ_LANES-1:0][S-1:0][NNQ_BFI_W-1:0] samples_o,
    output nnq_tag_t                                       tag_o,

    // Loss of signal, and its event in the cycle it sets
    output logic los_o,
    output logic los_event_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned SetStage = 3;
  localparam int unsigned CountW = $clog2(NNQ_N_SKEW);
  localparam int unsigned CoefBits = NNQ_FD_TAPS * NNQ_COEF_W;

  localparam logic [CountW-1:0] SwapCount = CountW'(NNQ_N_SKEW - 1);

  // The lanes flag a low beat in this stage
  localparam int unsigned LowStage = 4;
  localparam int unsigned RunW = $bits(rcfg_i.los_count);

  // Coefficients carry ten fraction bits
  localparam int unsigned CoefOne = 1 << (NNQ_COEF_W - 2);

  // Unit center tap
  localparam logic [NNQ_FD_TAPS-1:0][NNQ_COEF_W-1:0] CoefUnit =
      CoefBits'(CoefOne) << (NNQ_COEF_W * (NNQ_FD_TAPS / 2));

  // ---------------------------------------------------------------------------
  // Block tag
  // ---------------------------------------------------------------------------

  nnq_tag_t tag_q        [1:NNQ_LAT_ING];
  logic     adc_valid;
  logic     prev_valid_q;
  logic     beat_low;
  logic     los_next;

  assign adc_valid = adc_i.valid && ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      for (int stage = 1; stage <= NNQ_LAT_ING; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      prev_valid_q      <= adc_valid;

      tag_q[1]          <= '0;
      tag_q[1].valid    <= adc_valid;
      tag_q[1].first    <= adc_valid && !prev_valid_q;
      tag_q[1].slip     <= NNQ_SLIP_NONE;

      tag_q[2]          <= tag_q[1];
      tag_q[2].fmt      <= rcfg_i.fmt;
      tag_q[2].grad_pos <= rcfg_i.grad_pos;

      for (int stage = 3; stage <= NNQ_LAT_ING; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
      tag_q[LowStage+1].hold <= tag_q[LowStage].valid && (beat_low || los_next);
      tag_q[LowStage+1].los  <= tag_q[LowStage].valid && los_next;
    end
  end

  assign tag_o = tag_q[NNQ_LAT_ING];

  // ---------------------------------------------------------------------------
  // Skew set swap
  // ---------------------------------------------------------------------------

  logic              swap_pending_q;
  logic [CountW-1:0] swap_count_q;
  logic              set_sel_q;
  logic              swap;

  // A new activation wins over a swap that is due in the same cycle
  assign swap = swap_pending_q && !cfg_activated_i && (swap_count_q == SwapCount);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pending_q <= 1'b0;
      swap_count_q   <= '0;
      set_sel_q      <= 1'b0;
    end else if (cfg_activated_i) begin
      swap_pending_q <= 1'b1;
      swap_count_q   <= CountW'(1);
    end else if (swap) begin
      swap_pending_q <= 1'b0;
      set_sel_q      <= !set_sel_q;
    end else if (swap_pending_q) begin
      swap_count_q <= swap_count_q + 1'b1;
    end
  end

  // The set is chosen while the beat is in stage 1 and read in stage 3
  logic [SetStage:2] sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= '0;
    end else begin
      sel_q <= {sel_q[SetStage-1:2], set_sel_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient engine
  // ---------------------------------------------------------------------------

  logic                                               engine_busy;
  logic                                               coef_we;
  logic [  $clog2(NNQ_LANES)-1:0]                     coef_lane;
  logic [$clog2(NNQ_FD_TAPS)-1:0]                     coef_tap;
  logic [         NNQ_COEF_W-1:0]                     coef;
  logic                                               int_we;
  logic [          NNQ_LANES-1:0][NNQ_SKEW_INT_W-1:0] skew_int;

  nnq_skew_engine u_skew_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (cfg_activated_i),
      .skew_i     (rcfg_i.skew),
      .busy_o     (engine_busy),
      .coef_we_o  (coef_we),
      .coef_lane_o(coef_lane),
      .coef_tap_o (coef_tap),
      .coef_o     (coef),
      .int_we_o   (int_we),
      .skew_int_o (skew_int)
  );

  // ---------------------------------------------------------------------------
  // Skew set banks
  // ---------------------------------------------------------------------------

  logic [1:0][NNQ_LANES-1:0][NNQ_SKEW_INT_W-1:0]                 bank_int_q;
  logic [1:0][NNQ_LANES-1:0][   NNQ_FD_TAPS-1:0][NNQ_COEF_W-1:0] bank_coef_q;
  logic                                                          write_bank;

  // The engine only fills the bank that no beat in flight has selected
  assign write_bank = !set_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_int_q  <= '0;
      bank_coef_q <= {(2 * NNQ_LANES) {CoefUnit}};
    end else begin
      if (coef_we) begin
        bank_coef_q[write_bank][coef_lane][coef_tap] <= coef;
      end
      if (int_we) begin
        bank_int_q[write_bank] <= skew_int;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loss of signal
  // ---------------------------------------------------------------------------

  logic [NNQ_LANES-1:0] lane_low;
  logic                 los_q;
  logic                 los_shown_q;
  logic [     RunW-1:0] run_q;
  logic [       RunW:0] run_next;
  logic [       RunW:0] run_need;
  logic                 toward;
  logic                 flip;

  // A run of LOS_COUNT beats on the other side of the floor changes the state
  assign beat_low = |lane_low;
  assign toward   = tag_q[LowStage].valid && (los_q ? !beat_low : beat_low);
  assign run_next = (RunW + 1)'(run_q) + 1'b1;
  assign run_need = (rcfg_i.los_count == '0) ? (RunW + 1)'(1) : (RunW + 1)'(rcfg_i.los_count);
  assign flip     = toward && (run_next >= run_need);
  assign los_next = los_q ^ flip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_q       <= 1'b0;
      los_shown_q <= 1'b0;
      run_q       <= '0;
    end else begin
      los_q       <= los_next;
      los_shown_q <= los_q;
      if (tag_q[LowStage].valid) begin
        run_q <= (toward && !flip) ? run_next[RunW-1:0] : '0;
      end
    end
  end

  assign los_o       = los_q;
  assign los_event_o = los_q && !los_shown_q;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  for (genvar lane = 0; lane < NNQ_LANES; lane++) begin : g_lane
    logic [NNQ_SKEW_INT_W-1:0]                 lane_int;
    logic [   NNQ_FD_TAPS-1:0][NNQ_COEF_W-1:0] lane_coef;

    assign lane_int  = bank_int_q[sel_q[SetStage]][lane];
    assign lane_coef = bank_coef_q[sel_q[SetStage]][lane];

    nnq_ingest_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid_i     (adc_i.valid),
        .ready_i     (ready_i),
        .samples_i   (adc_i.lanes[lane]),
        .dc_en_i     (rcfg_i.dc_en),
        .dc_shift_i  (rcfg_i.dc_shift),
        .agc_en_i    (rcfg_i.agc_en),
        .agc_shift_i (rcfg_i.agc_shift),
        .agc_gain_i  (rcfg_i.agc_gain),
        .agc_target_i(rcfg_i.agc_target),
        .los_floor_i (rcfg_i.los_floor),
        .los_i       (los_q),
        .low_o       (lane_low[lane]),
        .skew_int_i  (lane_int),
        .coef_i      (lane_coef),
        .samples_o   (samples_o[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [NNQ_LAT_ING-1:0] settled_q;
  logic [NNQ_LAT_ING-1:0] valid_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q       <= '0;
      valid_history_q <= '0;
    end else begin
      settled_q       <= {settled_q[NNQ_LAT_ING-2:0], 1'b1};
      valid_history_q <= {valid_history_q[NNQ_LAT_ING-2:0], adc_valid};
    end
  end

  a_tag_latency :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    settled_q[NNQ_LAT_ING-1] |-> (tag_o.valid == valid_history_q[NNQ_LAT_ING-1])
  );

  a_first_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tag_o.first |-> tag_o.valid);

  a_hold_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tag_o.hold |-> tag_o.valid);

  a_los_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tag_o.los |-> tag_o.hold);

  a_los_needs_beat :
  assert property (@(posedge clk) disable iff (!rst_n) los_next != los_q |-> tag_q[LowStage].valid);

  a_swap_engine_idle :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !engine_busy);

  a_swap_timing :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    cfg_activated_i ##1 (!cfg_activated_i) [* NNQ_N_SKEW - 1] |-> swap
  );

  a_swap_changes_set :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> (set_sel_q != sel_q[2]));

  a_set_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !swap |=> (set_sel_q == sel_q[2]));

  // A bank is never written while a beat in stage 2 or 3 still reads it
  a_bank_write_idle :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (coef_we || int_we) |->
      (write_bank != sel_q[2]) && (write_bank != sel_q[3])
  );
`endif

endmodule
