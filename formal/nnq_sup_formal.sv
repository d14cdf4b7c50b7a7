// =============================================================================
// nnq_sup_formal.sv : proof harness of the supervisor recovery rules
// =============================================================================

module nnq_sup_formal
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_LAYOUT,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned QamW = nnq_qam_power_w(P)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input nnq_rcfg_t                                 rcfg_i,
    input nnq_y_t       [    NNQ_POLS-1:0][   P-1:0] y_i,
    input nnq_tag_t                                  y_tag_i,
    input nnq_tag_t                                  e_tag_i,
    input logic         [NNQ_ERRPOW_W-1:0]           err_pow_i,
    input nnq_tap_set_t                              tap_bank_i,
    input logic                                      load_cmd_i,
    input logic                                      restart_cmd_i,
    input logic         [    NNQ_POLS-1:0][QamW-1:0] qam_dec_i,
    input logic         [    NNQ_POLS-1:0][QamW-1:0] qam_err_i,
    input logic                                      qam_valid_i
);

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------

  // A window of 2^6 beats starts 13 cycles after an action and is decided 44
  // cycles after its last beat, so its own action comes 121 cycles after.
  localparam int unsigned SkipCycles = NNQ_SUP_SEEN - NNQ_LAT_ING + 1;
  localparam int unsigned MinActAge = SkipCycles + (1 << 6) - 1 + NNQ_SUP_DECIDE - NNQ_SUP_SEEN + 1;
  localparam int unsigned AgeW = 8;
  localparam logic [3:0] WinLog2 = 4'd6;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  nnq_rcfg_t                      rcfg;
  nnq_sup_act_t                   act;
  nnq_sup_state_e                 sup_state;
  logic                           sup_good;
  logic                           lock;
  logic           [NNQ_EVT_W-1:0] events;
  logic           [         31:0] sup_err;

  // The shortest window, so a decision is reached in the fewest cycles
  always_comb begin
    rcfg          = rcfg_i;
    rcfg.win_log2 = WinLog2;
  end

  nnq_supervisor #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rcfg_i       (rcfg),
      .y_i          (y_i),
      .y_tag_i      (y_tag_i),
      .e_tag_i      (e_tag_i),
      .err_pow_i    (err_pow_i),
      .tap_bank_i   (tap_bank_i),
      .load_cmd_i   (load_cmd_i),
      .restart_cmd_i(restart_cmd_i),
      .qam_dec_i    (qam_dec_i),
      .qam_err_i    (qam_err_i),
      .qam_valid_i  (qam_valid_i),
      .act_o        (act),
      .sup_state_o  (sup_state),
      .sup_good_o   (sup_good),
      .lock_o       (lock),
      .events_o     (events),
      .sup_err_o    (sup_err)
  );

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------

  logic                 started_q = 1'b0;
  logic                 software;
  logic                 any_act;
  logic                 recovery;
  logic                 own_act;
  logic                 load_req_q;
  logic                 sw_restart_q;
  logic                 recovery_q;
  logic                 recovery_q2;
  logic                 recenter_lock_q;
  logic                 lock_q;
  logic [         31:0] sup_err_q;
  logic [NNQ_EVT_W-1:0] events_q;
  logic [     AgeW-1:0] act_age_q;

  // A command acts in the cycle after its write
  assign software = sw_restart_q || load_req_q;
  assign any_act  = software || act.restart || act.rebuild || act.recenter;
  assign recovery = sup_state inside {NNQ_SUP_REBUILD, NNQ_SUP_RECENTER, NNQ_SUP_RESTART};
  assign own_act  = act.rebuild || act.recenter || (act.restart && !sw_restart_q);

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_req_q      <= 1'b0;
      sw_restart_q    <= 1'b0;
      recovery_q      <= 1'b0;
      recovery_q2     <= 1'b0;
      recenter_lock_q <= 1'b0;
      lock_q          <= 1'b0;
      sup_err_q       <= '0;
      events_q        <= '0;
      act_age_q       <= '1;
    end else begin
      load_req_q      <= load_cmd_i;
      sw_restart_q    <= restart_cmd_i;
      recovery_q      <= recovery;
      recovery_q2     <= recovery_q;
      recenter_lock_q <= (sup_state == NNQ_SUP_RECENTER) && lock;
      lock_q          <= lock;
      sup_err_q       <= sup_err;
      events_q        <= events;
      if (any_act) begin
        act_age_q <= AgeW'(1);
      end else if (act_age_q != '1) begin
        act_age_q <= act_age_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Reset in the first cycle only. Commands complete at most every other
  // cycle, so software pulses are never in consecutive cycles.
  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);
  assume property (@(posedge clk) !((load_cmd_i || restart_cmd_i) && software));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // The window rules need a count through a whole window. They are proved in
  // a task of their own (NNQ_FORMAL_WINDOW), so the other rules close in
  // seconds and each task has its own time limit.
`ifndef NNQ_FORMAL_WINDOW
  // At most one action, and a recovery state only in the cycle of its action
  assert property (@(posedge clk) !rst_n || (2'(act.restart) + 2'(act.rebuild) + 2'(act.recenter) <= 2'd1));
  assert property (@(posedge clk) !rst_n || (sup_state == NNQ_SUP_RESTART) == act.restart);
  assert property (@(posedge clk) !rst_n || (sup_state == NNQ_SUP_REBUILD) == act.rebuild);
  assert property (@(posedge clk) !rst_n || (sup_state == NNQ_SUP_RECENTER) == act.recenter);

  // A recovery is followed by ACQUIRE, by TRACK after a re-center under lock,
  // or by the restart of a software command in that cycle
  assert property (@(posedge clk) !rst_n || !recovery_q || !recovery || sw_restart_q);
  assert property (
    @(posedge clk) !rst_n || !recovery_q || sup_state != NNQ_SUP_TRACK || recenter_lock_q
  );

  // Recovery bound: ACQUIRE or TRACK again at most two cycles after a recovery
  assert property (@(posedge clk) !rst_n || !(recovery_q2 && recovery_q && recovery));

  // The good count is shown in ACQUIRE alone, and never in an action's cycle
  assert property (@(posedge clk) !rst_n || !sup_good || (sup_state == NNQ_SUP_ACQUIRE && !any_act));

  // Events are single-cycle pulses, and bit 7 belongs to another unit
  assert property (@(posedge clk) !rst_n || (events & events_q) == '0);
  assert property (@(posedge clk) !rst_n || !events[NNQ_EVT_PRBS_ERR]);
`else
  // No decision rests on a window that saw an action
  assert property (@(posedge clk) !rst_n || !own_act || act_age_q >= AgeW'(MinActAge));
  assert property (@(posedge clk) !rst_n || !(lock && !lock_q) || act_age_q >= AgeW'(MinActAge));
  assert property (@(posedge clk) !rst_n || sup_err == sup_err_q || act_age_q >= AgeW'(MinActAge));
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  cover property (@(posedge clk) rst_n && lock && !lock_q);
  cover property (@(posedge clk) rst_n && act.rebuild);
  cover property (@(posedge clk) rst_n && act.recenter);
  cover property (@(posedge clk) rst_n && act.restart && !sw_restart_q);

endmodule

// =============================================================================
// Window count of the accumulator
// =============================================================================

// A window closes when its count reaches the last index of the length it
// holds, the harness holds WIN_LOG2 at a length that needs no clamp, and no
// beat is counted while the beats of old taps pass. These helpers tie the
// held length and the skip to the count. Both tasks prove them, and they
// let the window task close within its limit.
module nnq_sup_accum_formal #(
    parameter int unsigned COUNT_W = 15
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        3:0] win_log2_i,
    input logic [        3:0] win_log2_q,
    input logic [COUNT_W-1:0] count_q,
    input logic [COUNT_W-1:0] last_index,
    input logic               skipping
);

  assert property (@(posedge clk) !rst_n || win_log2_q == win_log2_i);
  assert property (@(posedge clk) !rst_n || count_q <= last_index);
  assert property (@(posedge clk) !rst_n || !skipping || count_q == '0);

endmodule

bind nnq_sup_accum nnq_sup_accum_formal #(
    .COUNT_W(CountW)
) u_window_formal (
    .clk       (clk),
    .rst_n     (rst_n),
    .win_log2_i(win_log2_i),
    .win_log2_q(win_log2_q),
    .count_q   (count_q),
    .last_index(last_index),
    .skipping  (skip_q != '0)
);

// =============================================================================
// Good count and lock of the decisions
// =============================================================================

// The rules are written from the window's conditions and the configuration,
// not from the state machine's own gain and count terms. A window is counted
// unless it restarts or rebuilds, so a walked window counts in ACQUIRE.
module nnq_sup_count_formal
  import nnq_pkg::*;
#(
    parameter int unsigned GOOD_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  decide,
    input logic                  auto_en,
    input logic [           3:0] lock_count,
    input logic                  diverged,
    input logic                  singular,
    input logic                  walked,
    input logic                  good,
    input logic                  lock,
    input logic [    GOOD_W-1:0] good_count,
    input logic                  action,
    input logic                  recenter,
    input logic                  software,
    input logic                  los,
    input nnq_sup_state_e        state,
    input logic                  lock_gained
);

`ifndef NNQ_FORMAL_WINDOW
  logic [GOOD_W:0] need;
  logic            counted;
  logic            reaches;
  logic            recenters;

  assign need      = (lock_count == '0) ? (GOOD_W + 1)'(1) : (GOOD_W + 1)'(lock_count);
  assign counted   = !(auto_en && (diverged || singular));
  assign reaches   = (GOOD_W + 1)'(good_count) + 1'b1 >= need;
  assign recenters = auto_en && !diverged && !singular && walked;

  // Decision and action of the cycle before
  logic              gain_q;
  logic              gain_recenter_q;
  logic              advance_q;
  logic              drop_q;
  logic              kept_q;
  logic              track_q;
  logic              cleared_q;
  logic [GOOD_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q          <= 1'b0;
      gain_recenter_q <= 1'b0;
      advance_q       <= 1'b0;
      drop_q          <= 1'b0;
      kept_q          <= 1'b0;
      track_q         <= 1'b0;
      cleared_q       <= 1'b0;
      count_q         <= '0;
    end else begin
      gain_q          <= decide && !lock && counted && good && reaches;
      gain_recenter_q <= decide && !lock && counted && good && reaches && recenters;
      advance_q       <= decide && !lock && counted && good && !reaches;
      drop_q          <= decide && !lock && !(counted && good);
      kept_q          <= recenter && !los;
      track_q         <= recenter && lock && !los;
      cleared_q       <= (action && !recenter) || los;
      count_q         <= good_count;
    end
  end

  // Rule 4 in ACQUIRE, walked windows included
  assert property (@(posedge clk) !rst_n || !advance_q || good_count == count_q + 1'b1);
  assert property (@(posedge clk) !rst_n || !drop_q || good_count == '0);
  assert property (@(posedge clk) !rst_n || !gain_q || (lock && good_count == '0));

  // A decision that re-centers and gains lock shows both in its cycle,
  // unless a command overrides the re-center there
  assert property (
    @(posedge clk) !rst_n || !gain_recenter_q || (lock_gained && (state == NNQ_SUP_RECENTER || software))
  );

  // A re-center keeps the good count and lock, a loss of signal aside
  assert property (@(posedge clk) !rst_n || !kept_q || good_count == count_q);
  assert property (@(posedge clk) !rst_n || !track_q || (lock && (state == NNQ_SUP_TRACK || software)));

  // Every other action, and a loss of signal, clears both
  assert property (@(posedge clk) !rst_n || !cleared_q || (good_count == '0 && !lock));
`endif

endmodule

bind nnq_sup_fsm nnq_sup_count_formal #(
    .GOOD_W(GoodW)
) u_count_formal (
    .clk        (clk),
    .rst_n      (rst_n),
    .decide     (decide),
    .auto_en    (rcfg_i.auto_en),
    .lock_count (rcfg_i.lock_count),
    .diverged   (diverged),
    .singular   (singular),
    .walked     (walked),
    .good       (good),
    .lock       (lock_q),
    .good_count (good_q),
    .action     (act_any_o),
    .recenter   (act_o.recenter),
    .software   (sw_restart_q || load_req_q),
    .los        (los_i),
    .state      (sup_state_o),
    .lock_gained(events_o[NNQ_EVT_LOCK_GAINED])
);
