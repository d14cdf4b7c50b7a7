// =============================================================================
// nnq_sup_fsm.sv : supervisor decisions, state, counts and actions
// =============================================================================

module nnq_sup_fsm
  import nnq_pkg::*;
#(
    parameter  int unsigned NORM_W   = 26,
    parameter  int unsigned MOMENT_W = 30,
    localparam int unsigned CountW   = 9
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // Only the supervisor fields are read
    input nnq_rcfg_t rcfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic      close_i,
    input logic      los_i,

    // Window metrics
    input logic [         31:0] err_mean_i,
    input logic [         31:0] px_mean_i,
    input logic [         31:0] py_mean_i,
    input logic [   NORM_W-1:0] norm_i,
    input logic [ MOMENT_W-1:0] moment_i,
    input logic [NNQ_REV_W-1:0] rebuild_r_i,

    // Ratio test counts
    input logic [CountW-1:0] corr_count_i,
    input logic [CountW-1:0] det_count_i,
    input logic [CountW-1:0] walk_count_i,
    input logic [CountW-1:0] disp_x_count_i,
    input logic [CountW-1:0] disp_y_count_i,
    input logic              qam_i,

    // Decision error test, of a window whose beats are all 16QAM
    input logic qam_all_i,
    input logic off_grid_i,
    input logic off_grid_keep_i,

    // Tap load and restart written in this cycle
    input logic load_cmd_i,
    input logic restart_cmd_i,

    output nnq_sup_act_t                   act_o,
    output logic                           act_any_o,
    output nnq_sup_state_e                 sup_state_o,
    output logic                           sup_good_o,
    output logic                           lock_o,
    output logic           [NNQ_EVT_W-1:0] events_o,
    output logic           [         31:0] sup_err_o
);

  // ---------------------------------------------------------------------------
  // Widths and timing
  // ---------------------------------------------------------------------------

  localparam int unsigned DecideStep = NNQ_SUP_DECIDE - NNQ_SUP_SEEN;
  localparam int unsigned EvalW = $clog2(DecideStep + 1);
  localparam int unsigned GoodW = 4;
  localparam int unsigned AcqW = 16;

  localparam int unsigned NormCmpW = $bits(rcfg_i.norm_max);

  // ---------------------------------------------------------------------------
  // Software commands
  // ---------------------------------------------------------------------------

  // A command acts in the cycle after its write, from these flops
  logic load_req_q;
  logic sw_restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_req_q   <= 1'b0;
      sw_restart_q <= 1'b0;
    end else begin
      load_req_q   <= load_cmd_i;
      sw_restart_q <= restart_cmd_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Evaluation timer
  // ---------------------------------------------------------------------------

  logic             eval_busy_q;
  logic [EvalW-1:0] eval_step_q;
  logic             decide;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_busy_q <= 1'b0;
      eval_step_q <= '0;
    end else if (act_any_o || los_i) begin
      eval_busy_q <= 1'b0;
      eval_step_q <= '0;
    end else if (close_i) begin
      eval_busy_q <= 1'b1;
      eval_step_q <= EvalW'(1);
    end else if (eval_busy_q) begin
      eval_busy_q <= (eval_step_q != EvalW'(DecideStep));
      eval_step_q <= eval_step_q + 1'b1;
    end
  end

  // An action or a loss of signal in the decision cycle itself also aborts
  // the decision
  assign decide = eval_busy_q && (eval_step_q == EvalW'(DecideStep)) && !act_any_o && !los_i;

  // ---------------------------------------------------------------------------
  // Conditions
  // ---------------------------------------------------------------------------

  // Each threshold is compared with the count of passing thresholds, because
  // the threshold is read in the decision cycle itself.
  logic corr_high;
  logic det_low;

  assign corr_high = CountW'(rcfg_i.t_corr) < corr_count_i;
  assign det_low   = CountW'(rcfg_i.t_det) >= det_count_i;

  // The threshold compares are registered one cycle ahead of the decision,
  // so they read the configuration of that cycle. The window means, the tap
  // metrics and the acquisition count hold through it.
  logic [AcqW-1:0] acq_next;
  logic            diverged_q;
  logic            quiet_q;
  logic            err_low_q;
  logic            err_high_q;
  logic            timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diverged_q <= 1'b0;
      quiet_q    <= 1'b0;
      err_low_q  <= 1'b0;
      err_high_q <= 1'b0;
      timeout_q  <= 1'b0;
    end else begin
      diverged_q <= (NormCmpW'(norm_i) > rcfg_i.norm_max) || (NormCmpW'(norm_i) < rcfg_i.norm_min);
      quiet_q    <= (px_mean_i < rcfg_i.pwr_min) || (py_mean_i < rcfg_i.pwr_min);
      err_low_q  <= err_mean_i < rcfg_i.lock_th;
      err_high_q <= err_mean_i >= rcfg_i.unlock_th;
      timeout_q  <= (rcfg_i.acq_timeout != '0) && (acq_next >= rcfg_i.acq_timeout);
    end
  end

  logic [CountW-1:0] disp_count;
  logic [CountW-1:0] disp_good;
  logic [CountW-1:0] disp_keep;
  logic              mixed;
  logic              mixed_keep;

  assign disp_count = (disp_x_count_i > disp_y_count_i) ? disp_x_count_i : disp_y_count_i;
  // A window must pass the good limit to count toward lock, and lock is kept
  // while the keep limit is met
  assign disp_good  = CountW'(qam_i ? rcfg_i.disp_good_16qam : rcfg_i.disp_good_qpsk);
  assign disp_keep  = CountW'(qam_i ? rcfg_i.disp_keep_16qam : rcfg_i.disp_keep_qpsk);
  assign mixed      = disp_good < disp_count;
  assign mixed_keep = disp_keep < disp_count;

  logic walked;

  assign walked = CountW'(rcfg_i.t_walk) < walk_count_i;

  logic off_grid;
  logic off_grid_keep;

  assign off_grid      = qam_all_i && off_grid_i;
  assign off_grid_keep = qam_all_i && off_grid_keep_i;

  logic diverged;
  logic singular;
  logic quiet;
  logic good;
  logic bad;

  assign diverged = diverged_q;
  assign singular = corr_high || det_low;
  assign quiet    = quiet_q;
  assign good     = err_low_q && !quiet && !singular && !mixed && !off_grid;
  assign bad      = err_high_q || quiet || mixed_keep || off_grid_keep;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  nnq_sup_state_e                 state_q;
  logic                           lock_q;
  logic           [    GoodW-1:0] good_q;
  logic           [     AcqW-1:0] acq_q;
  logic                           restart_div_q;
  logic           [NNQ_REV_W-1:0] rebuild_r_q;
  logic                           recenter_up_q;
  logic           [         31:0] sup_err_q;

  logic                           restart_div;
  logic                           rebuild;
  logic                           recenter;
  logic                           recovery;
  logic                           counted;
  logic           [      GoodW:0] good_next;
  logic           [      GoodW:0] good_need;
  logic                           gain;
  logic                           lose;
  logic                           timeout;

  assign restart_div = rcfg_i.auto_en && diverged;
  assign rebuild = rcfg_i.auto_en && !diverged && singular;
  assign recenter = rcfg_i.auto_en && !diverged && !singular && walked;
  assign recovery = restart_div || rebuild || recenter;
  // A re-center leaves the output as it was but for the tap that falls off,
  // so a window that only re-centers still counts toward lock
  assign counted = !restart_div && !rebuild;

  assign good_next = (GoodW + 1)'(good_q) + 1'b1;
  assign good_need = (rcfg_i.lock_count == '0) ? (GoodW + 1)'(1) : (GoodW + 1)'(rcfg_i.lock_count);
  assign acq_next = (acq_q == '1) ? acq_q : acq_q + 1'b1;

  assign gain = !lock_q && counted && good && (good_next >= good_need);
  assign lose = lock_q && !recovery && bad;
  // A window lost for want of input power starts the acquisition count, so
  // a dead input restarts ACQ_TIMEOUT windows after it is first seen
  logic acq_counts;

  assign acq_counts = !lock_q || (lose && quiet);
  assign timeout = acq_counts && rcfg_i.auto_en && !recovery && !gain && timeout_q;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= NNQ_SUP_ACQUIRE;
      lock_q        <= 1'b0;
      good_q        <= '0;
      acq_q         <= '0;
      restart_div_q <= 1'b0;
      rebuild_r_q   <= '0;
      recenter_up_q <= 1'b0;
      sup_err_q     <= '0;
    end else if (act_any_o || los_i) begin
      // A re-center keeps lock and the good count, and a loss of signal
      // leaves the acquisition count as it is
      state_q <= (act_o.recenter && lock_q && !los_i) ? NNQ_SUP_TRACK : NNQ_SUP_ACQUIRE;
      lock_q  <= act_o.recenter && lock_q && !los_i;
      if (!act_o.recenter || los_i) begin
        good_q <= '0;
      end
      if (act_o.restart) begin
        acq_q <= '0;
      end
    end else if (decide) begin
      sup_err_q <= err_mean_i;

      if (restart_div || timeout) begin
        state_q       <= NNQ_SUP_RESTART;
        restart_div_q <= restart_div;
      end else if (rebuild) begin
        state_q     <= NNQ_SUP_REBUILD;
        rebuild_r_q <= rebuild_r_i;
      end else if (recenter) begin
        state_q       <= NNQ_SUP_RECENTER;
        recenter_up_q <= moment_i[MOMENT_W-1];
      end else if (gain) begin
        state_q <= NNQ_SUP_TRACK;
      end else if (lose) begin
        state_q <= NNQ_SUP_ACQUIRE;
      end

      if (gain) begin
        lock_q <= 1'b1;
      end else if (lose || restart_div || rebuild) begin
        lock_q <= 1'b0;
      end

      if (!lock_q) begin
        good_q <= (good && counted && !gain) ? good_next[GoodW-1:0] : '0;
      end
      if (acq_counts) begin
        acq_q <= gain ? '0 : acq_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Actions
  // ---------------------------------------------------------------------------

  // A software restart wins over every action, and a software load wins over
  // a rebuild or re-center. Both also count as actions.
  logic sup_restart;
  logic sup_rebuild;
  logic sup_recenter;

  assign sup_restart = (state_q == NNQ_SUP_RESTART);
  assign sup_rebuild = (state_q == NNQ_SUP_REBUILD) && !sw_restart_q && !load_req_q;
  assign sup_recenter = (state_q == NNQ_SUP_RECENTER) && !sw_restart_q && !load_req_q;

  assign act_o.restart = sw_restart_q || sup_restart;
  assign act_o.rebuild = sup_rebuild;
  assign act_o.rebuild_r = sup_rebuild ? rebuild_r_q : '0;
  assign act_o.recenter = sup_recenter;
  assign act_o.recenter_up = sup_recenter && recenter_up_q;

  assign act_any_o = sw_restart_q || load_req_q
                  || (state_q inside {NNQ_SUP_RESTART, NNQ_SUP_REBUILD, NNQ_SUP_RECENTER});

  always_comb begin
    if (act_o.restart) begin
      sup_state_o = NNQ_SUP_RESTART;
    end else if (act_o.rebuild) begin
      sup_state_o = NNQ_SUP_REBUILD;
    end else if (act_o.recenter) begin
      sup_state_o = NNQ_SUP_RECENTER;
    end else if (lock_q) begin
      sup_state_o = NNQ_SUP_TRACK;
    end else begin
      sup_state_o = NNQ_SUP_ACQUIRE;
    end
  end

  // An action other than a re-center clears the good count in the next
  // cycle, and every action cycle is masked here, so a 16QAM beat that meets
  // one takes the constant-modulus radius as it does in TRACK.
  assign sup_good_o = (good_q != '0) && !act_any_o;

  // ---------------------------------------------------------------------------
  // Lock and events
  // ---------------------------------------------------------------------------

  logic lock_shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_shown_q <= 1'b0;
    end else begin
      lock_shown_q <= lock_q;
    end
  end

  assign lock_o    = lock_q;
  assign sup_err_o = sup_err_q;

  always_comb begin
    events_o                      = '0;
    events_o[NNQ_EVT_LOCK_GAINED] = lock_q && !lock_shown_q;
    events_o[NNQ_EVT_LOCK_LOST]   = !lock_q && lock_shown_q;
    events_o[NNQ_EVT_REBUILD]     = act_o.rebuild;
    events_o[NNQ_EVT_RECENTER]    = act_o.recenter;
    events_o[NNQ_EVT_RESTART_DIV] = sup_restart && restart_div_q && !sw_restart_q;
    events_o[NNQ_EVT_RESTART_TMO] = sup_restart && !restart_div_q && !sw_restart_q;
    events_o[NNQ_EVT_RESTART_SW]  = sw_restart_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A window of at least 2^6 beats, started SkipCycles after an action, is
  // decided DecideStep cycles after its last beat.
  localparam int unsigned SkipCycles = NNQ_SUP_SEEN - NNQ_LAT_ING + 1;
  localparam int unsigned MinDecideAge = SkipCycles + (1 << 6) - 1 + DecideStep;
  localparam int unsigned AgeW = 8;

  logic [AgeW-1:0] act_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_age_q <= '1;
    end else if (act_any_o) begin
      act_age_q <= AgeW'(1);
    end else if (act_age_q != '1) begin
      act_age_q <= act_age_q + 1'b1;
    end
  end

  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {act_o.restart, act_o.rebuild, act_o.recenter}
  ));

  a_state_is_action :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (sup_state_o == NNQ_SUP_RESTART) == act_o.restart
    && (sup_state_o == NNQ_SUP_REBUILD) == act_o.rebuild
    && (sup_state_o == NNQ_SUP_RECENTER) == act_o.recenter
  );

  a_recovery_one_cycle :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    sup_state_o inside {NNQ_SUP_REBUILD, NNQ_SUP_RECENTER, NNQ_SUP_RESTART}
    |=> sup_state_o inside {NNQ_SUP_ACQUIRE, NNQ_SUP_TRACK} || sw_restart_q
  );

  a_track_after_recenter :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    sup_state_o inside {NNQ_SUP_REBUILD, NNQ_SUP_RECENTER, NNQ_SUP_RESTART}
    && !(sup_state_o == NNQ_SUP_RECENTER && lock_o)
    |=> sup_state_o != NNQ_SUP_TRACK
  );

  a_decide_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> act_age_q >= AgeW'(MinDecideAge));

  a_lock_after_abort :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lock_o && !lock_shown_q |-> act_age_q >= AgeW'(MinDecideAge + 1)
  );

  logic recovery_shown;
  logic own_act;

  assign recovery_shown = sup_state_o inside {NNQ_SUP_REBUILD, NNQ_SUP_RECENTER, NNQ_SUP_RESTART};
  assign own_act = act_o.rebuild || act_o.recenter || (act_o.restart && !sw_restart_q);

  // A software restart can follow a recovery once, never twice
  a_recovery_bound :
  assert property (
    @(posedge clk) disable iff (!rst_n) recovery_shown ##1 recovery_shown |=> !recovery_shown
  );

  a_action_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) own_act |-> act_age_q >= AgeW'(MinDecideAge + 1));

  a_sup_err_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      sup_err_o
  ) |-> act_age_q >= AgeW'(MinDecideAge + 1));

  a_lock_is_track :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    state_q inside {NNQ_SUP_ACQUIRE, NNQ_SUP_TRACK} |-> lock_q == (state_q == NNQ_SUP_TRACK)
  );

  a_recenter_keeps_count :
  assert property (
    @(posedge clk) disable iff (!rst_n) act_o.recenter && !los_i |=> good_q == $past(good_q)
  );

  // Good count and lock, from the window's conditions and the configuration
  logic           window_counted;
  logic [GoodW:0] count_need;
  logic           count_reached;
  logic           adds_one;
  logic           reaches_lock;

  assign window_counted = !(rcfg_i.auto_en && (diverged || singular));
  assign count_need = (rcfg_i.lock_count == '0) ? (GoodW + 1)'(1) : (GoodW + 1)'(rcfg_i.lock_count);
  assign count_reached = (GoodW + 1)'(good_q) + 1'b1 >= count_need;
  assign adds_one = decide && !lock_q && window_counted && good && !count_reached;
  assign reaches_lock = decide && !lock_q && window_counted && good && count_reached;

  a_good_window_counts :
  assert property (@(posedge clk) disable iff (!rst_n) adds_one |=> good_q == $past(good_q) + 1'b1);

  a_other_window_clears :
  assert property (
    @(posedge clk) disable iff (!rst_n) decide && !lock_q && !(window_counted && good) |=> good_q == '0
  );

  a_count_gains_lock :
  assert property (@(posedge clk) disable iff (!rst_n) reaches_lock |=> lock_q && good_q == '0);

  // A command in the re-center's cycle overrides it
  a_recenter_gains_lock :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    reaches_lock && rcfg_i.auto_en && walked
    |=> events_o[NNQ_EVT_LOCK_GAINED] && (sup_state_o == NNQ_SUP_RECENTER || sw_restart_q || load_req_q)
  );

  a_recenter_keeps_lock :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    act_o.recenter && lock_q && !los_i
    |=> lock_q && (sup_state_o == NNQ_SUP_TRACK || sw_restart_q || load_req_q)
  );

  a_action_clears_count :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (act_any_o && !act_o.recenter) || los_i |=> good_q == '0 && !lock_q
  );

  a_good_in_acquire :
  assert property (
    @(posedge clk) disable iff (!rst_n) sup_good_o |-> sup_state_o == NNQ_SUP_ACQUIRE && !act_any_o
  );

  a_rebuild_range :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    act_o.rebuild |-> act_o.rebuild_r >= NNQ_REV_W'(12) && act_o.rebuild_r <= NNQ_REV_W'(16)
  );

  for (genvar i = 0; i < NNQ_EVT_W; i++) begin : g_event_pulse
    a_event_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) events_o[i] |=> !events_o[i]);
  end

  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) restart_cmd_i |=> !restart_cmd_i);

  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) load_cmd_i |=> !load_cmd_i);

  // A window off the grid never counts toward lock, and one far off it never keeps lock
  a_off_grid_not_good :
  assert property (@(posedge clk) disable iff (!rst_n) decide && off_grid |-> !good);

  a_off_grid_keep_loses :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    decide && lock_q && !recovery && off_grid_keep |=> !lock_q
  );
`endif

endmodule
