// =============================================================================
// nnq_top_cover.sv : cover points of the top level
// =============================================================================

module nnq_top_cover
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned P   = CFG.SYMS_PER_CLK,
    localparam int unsigned G   = CFG.GRAD_SYMS
) (
    // verilator lint_off UNUSEDSIGNAL
    // Only some fields of the structs are read
    input logic clk,
    input logic rst_n,
    input logic ready,

    // APB port
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,

    // Beats, configuration and supervisor
    input logic                         adc_valid,
    input logic                         cfg_activated,
    input nnq_sup_act_t                 act,
    input logic                         lock,
    input logic                         load_req,
    input logic                         sw_restart,
    input logic         [NNQ_EVT_W-1:0] events,

    // Datapath
    input nnq_tag_t                            y_tag,
    input nnq_y_t        [NNQ_POLS-1:0][P-1:0] y,
    input nnq_tag_t                            e_tag,
    input nnq_e_t        [NNQ_POLS-1:0][G-1:0] e,
    input nnq_tag_t                            cr_tag,
    input nnq_soft_t     [NNQ_POLS-1:0][P-1:0] cr_soft,
    input nnq_tap_dist_t                       taps,
    input nnq_tag_t                            window_tag
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned NewSetLead = 7;

  localparam logic signed [NNQ_Y_W-1:0] YMax = {1'b0, {(NNQ_Y_W - 1) {1'b1}}};
  localparam logic signed [NNQ_Y_W-1:0] YMin = {1'b1, {(NNQ_Y_W - 1) {1'b0}}};
  localparam logic signed [NNQ_E_W-1:0] EMax = {1'b0, {(NNQ_E_W - 1) {1'b1}}};
  localparam logic signed [NNQ_E_W-1:0] EMin = {1'b1, {(NNQ_E_W - 1) {1'b0}}};
  localparam logic signed [NNQ_SOFT_W-1:0] SoftMax = {1'b0, {(NNQ_SOFT_W - 1) {1'b1}}};
  localparam logic signed [NNQ_SOFT_W-1:0] SoftMin = {1'b1, {(NNQ_SOFT_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Actions and their start state
  // ---------------------------------------------------------------------------

  logic restart_div;
  logic restart_tmo;
  logic restart_sw;
  logic sup_restart;
  logic load;

  // The state an action starts from is that of the cycle before, because a
  // restart or rebuild clears lock in the cycle it is made
  logic lock_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
    end else begin
      lock_q <= lock;
    end
  end

  assign restart_div = events[NNQ_EVT_RESTART_DIV];
  assign restart_tmo = events[NNQ_EVT_RESTART_TMO];
  assign restart_sw  = events[NNQ_EVT_RESTART_SW];
  assign sup_restart = act.restart && !sw_restart;
  assign load        = load_req && !act.restart;

  c_restart_div_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) restart_div && !lock_q);
  c_restart_div_track :
  cover property (@(posedge clk) disable iff (!rst_n) restart_div && lock_q);
  c_restart_tmo_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) restart_tmo && !lock_q);
  c_restart_sw_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) restart_sw && !lock_q);
  c_restart_sw_track :
  cover property (@(posedge clk) disable iff (!rst_n) restart_sw && lock_q);
  c_rebuild_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) act.rebuild && !lock_q);
  c_rebuild_track :
  cover property (@(posedge clk) disable iff (!rst_n) act.rebuild && lock_q);
  c_recenter_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) act.recenter && !lock_q);
  c_recenter_track :
  cover property (@(posedge clk) disable iff (!rst_n) act.recenter && lock_q);
  c_load_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) load && !lock_q);
  c_load_track :
  cover property (@(posedge clk) disable iff (!rst_n) load && lock_q);

  // A commit that becomes active in the cycle of a supervisor action
  c_commit_at_restart :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_activated && sup_restart);
  c_commit_at_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_activated && act.rebuild);
  c_commit_at_recenter :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_activated && act.recenter);

  // ---------------------------------------------------------------------------
  // Input gaps at an action and at a slip
  // ---------------------------------------------------------------------------

  // The first beat filtered with a new set arrives 7 cycles before the action,
  // so a gap there moves the start of the next window
  logic [NewSetLead-1:0] valid_hist_q;
  logic                  new_set_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_hist_q <= '0;
    end else begin
      valid_hist_q <= {valid_hist_q[NewSetLead-2:0], adc_valid};
    end
  end

  assign new_set_gap = !valid_hist_q[NewSetLead-1];

  c_gap_at_restart :
  cover property (@(posedge clk) disable iff (!rst_n) act.restart && new_set_gap);
  c_gap_at_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) act.rebuild && new_set_gap);
  c_gap_at_recenter :
  cover property (@(posedge clk) disable iff (!rst_n) act.recenter && new_set_gap);
  c_gap_at_load :
  cover property (@(posedge clk) disable iff (!rst_n) load && new_set_gap);

  // A slip that reaches the butterfly with an invalid beat waits for a valid
  // one. The window tag leaves the butterfly one clock after that beat.
  c_gap_at_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(taps.slip == NNQ_SLIP_SKIP) && !window_tag.valid);
  c_gap_at_repeat :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(taps.slip == NNQ_SLIP_REPEAT) && !window_tag.valid);

  // ---------------------------------------------------------------------------
  // Sample phase and format
  // ---------------------------------------------------------------------------

  c_phase_0 :
  cover property (@(posedge clk) disable iff (!rst_n) y_tag.valid && !y_tag.phase);
  c_phase_1 :
  cover property (@(posedge clk) disable iff (!rst_n) y_tag.valid && y_tag.phase);

  // Format of the last valid beat, compared with the next under lock
  nnq_fmt_e last_fmt_q;
  logic     seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fmt_q <= NNQ_FMT_QPSK;
      seen_q     <= 1'b0;
    end else if (y_tag.valid) begin
      last_fmt_q <= y_tag.fmt;
      seen_q     <= 1'b1;
    end
  end

  if (CFG.EN_16QAM) begin : g_switch
    c_switch_to_16qam_locked :
    cover property (@(posedge clk) disable iff (!rst_n)
        y_tag.valid && seen_q && lock && last_fmt_q == NNQ_FMT_QPSK && y_tag.fmt == NNQ_FMT_16QAM);
    c_switch_to_qpsk_locked :
    cover property (@(posedge clk) disable iff (!rst_n)
        y_tag.valid && seen_q && lock && last_fmt_q == NNQ_FMT_16QAM && y_tag.fmt == NNQ_FMT_QPSK);
  end

  // ---------------------------------------------------------------------------
  // Values at their limits
  // ---------------------------------------------------------------------------

  logic y_high;
  logic y_low;
  logic e_high;
  logic e_low;
  logic soft_high;
  logic soft_low;

  always_comb begin
    y_high    = 1'b0;
    y_low     = 1'b0;
    e_high    = 1'b0;
    e_low     = 1'b0;
    soft_high = 1'b0;
    soft_low  = 1'b0;
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        y_high |= y[pol][n].re == YMax || y[pol][n].im == YMax;
        y_low |= y[pol][n].re == YMin || y[pol][n].im == YMin;
        soft_high |= cr_soft[pol][n].re == SoftMax || cr_soft[pol][n].im == SoftMax;
        soft_low |= cr_soft[pol][n].re == SoftMin || cr_soft[pol][n].im == SoftMin;
      end
      for (int j = 0; j < G; j++) begin
        e_high |= e[pol][j].re == EMax || e[pol][j].im == EMax;
        e_low |= e[pol][j].re == EMin || e[pol][j].im == EMin;
      end
    end
  end

  c_y_high :
  cover property (@(posedge clk) disable iff (!rst_n) y_tag.valid && y_high);
  c_y_low :
  cover property (@(posedge clk) disable iff (!rst_n) y_tag.valid && y_low);
  c_e_high :
  cover property (@(posedge clk) disable iff (!rst_n) e_tag.valid && e_high);
  c_e_low :
  cover property (@(posedge clk) disable iff (!rst_n) e_tag.valid && e_low);
  c_soft_high :
  cover property (@(posedge clk) disable iff (!rst_n) cr_tag.valid && soft_high);
  c_soft_low :
  cover property (@(posedge clk) disable iff (!rst_n) cr_tag.valid && soft_low);

  // ---------------------------------------------------------------------------
  // Access in the first cycle out of reset
  // ---------------------------------------------------------------------------

  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready;
    end
  end

  c_write_first_cycle :
  cover property (@(posedge clk) ready && !ready_q && psel && penable && pwrite && pready);
  c_read_first_cycle :
  cover property (@(posedge clk) ready && !ready_q && psel && penable && !pwrite);

endmodule
