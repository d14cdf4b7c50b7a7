// =============================================================================
// nnq_supervisor.sv : lock detection and recovery actions
// =============================================================================

module nnq_supervisor
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned QAM_POWER_W = nnq_qam_power_w(P)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input nnq_rcfg_t                              rcfg_i,
    input nnq_y_t       [    NNQ_POLS-1:0][P-1:0] y_i,
    input nnq_tag_t                               y_tag_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the valid, hold and loss of signal are read
    input nnq_tag_t                               e_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [NNQ_ERRPOW_W-1:0]        err_pow_i,
    input nnq_tap_set_t                           tap_bank_i,
    input logic                                   load_cmd_i,
    input logic                                   restart_cmd_i,

    // 16QAM beat sums of the SNR estimate (cycle t + 56)
    input logic [NNQ_POLS-1:0][QAM_POWER_W-1:0] qam_dec_i,
    input logic [NNQ_POLS-1:0][QAM_POWER_W-1:0] qam_err_i,
    input logic                                 qam_valid_i,

    output nnq_sup_act_t                   act_o,
    output nnq_sup_state_e                 sup_state_o,
    output logic                           sup_good_o,
    output logic                           lock_o,
    output logic           [NNQ_EVT_W-1:0] events_o,
    output logic           [         31:0] sup_err_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned G = CFG.GRAD_SYMS;
  localparam int unsigned Lags = 5;
  localparam int unsigned MaxWinLog2 = 15;
  localparam int unsigned BeatPowW = 2 * NNQ_Y_W + $clog2(G);
  localparam int unsigned BeatCorrW = BeatPowW + 1;
  localparam int unsigned WinPowW = BeatPowW + MaxWinLog2;
  localparam int unsigned WinCorrW = BeatCorrW + MaxWinLog2;
  localparam int unsigned GainW = NNQ_TAP_W + $clog2(NNQ_NUM_TAPS);
  localparam int unsigned NormW = 2 * NNQ_TAP_W + $clog2(NNQ_FILTERS) + $clog2(NNQ_NUM_TAPS);
  localparam int unsigned WalkNormW = 2 * (NNQ_TAP_W + 2) + $clog2(
      NNQ_FILTERS
  ) + $clog2(
      NNQ_NUM_TAPS
  );
  localparam int unsigned MomentW = WalkNormW + 4;
  localparam int unsigned RatioW = 32;
  localparam int unsigned CorrTestW = RatioW + 8;
  localparam int unsigned WalkTestW = MomentW + 4;
  localparam int unsigned CountW = 9;
  localparam int unsigned DispShift = 5;
  localparam int unsigned BeatQuadW = 2 * (2 * NNQ_Y_W - DispShift) + $clog2(G);
  localparam int unsigned DispLift = 6 + $clog2(G) + 2 * DispShift;
  localparam int unsigned MeanDelay = 3;

  // ---------------------------------------------------------------------------
  // Beat sums
  // ---------------------------------------------------------------------------

  logic [ BeatPowW-1:0]                beat_px;
  logic [ BeatPowW-1:0]                beat_py;
  logic [     Lags-1:0][BeatCorrW-1:0] beat_corr_re;
  logic [     Lags-1:0][BeatCorrW-1:0] beat_corr_im;
  logic                                beat_valid;
  logic [BeatQuadW-1:0]                beat_qx;
  logic [BeatQuadW-1:0]                beat_qy;
  logic                                beat_qam;

  nnq_sup_beat #(
      .CFG       (CFG),
      .DISP_SHIFT(DispShift)
  ) u_beat (
      .clk      (clk),
      .rst_n    (rst_n),
      .y_i      (y_i),
      .y_tag_i  (y_tag_i),
      .px_o     (beat_px),
      .py_o     (beat_py),
      .corr_re_o(beat_corr_re),
      .corr_im_o(beat_corr_im),
      .valid_o  (beat_valid),
      .qx_o     (beat_qx),
      .qy_o     (beat_qy),
      .qam_o    (beat_qam)
  );

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------

  logic                             act_any;
  logic                             los_beat;
  logic                             close;
  logic [WinPowW-1:0]               win_px;
  logic [WinPowW-1:0]               win_py;
  logic [   Lags-1:0][WinCorrW-1:0] win_corr_re;
  logic [   Lags-1:0][WinCorrW-1:0] win_corr_im;
  logic [       31:0]               err_mean;
  logic [       31:0]               px_mean;
  logic [       31:0]               py_mean;
  logic [       31:0]               qx_mean;
  logic [       31:0]               qy_mean;
  logic                             win_qam;
  logic                             win_qam_all;
  logic                             member_beat;
  logic                             member_first;
  logic                             member_last;

  nnq_sup_accum #(
      .CFG        (CFG),
      .BEAT_QUAD_W(BeatQuadW)
  ) u_accum (
      .clk          (clk),
      .rst_n        (rst_n),
      .e_valid_i    (e_tag_i.valid),
      // Only a beat under loss of signal is left out of the window, so chance
      // low beats of a live signal do not move the window boundaries
      .e_los_i      (e_tag_i.los),
      .err_pow_i    (err_pow_i),
      .px_i         (beat_px),
      .py_i         (beat_py),
      .corr_re_i    (beat_corr_re),
      .corr_im_i    (beat_corr_im),
      .beat_valid_i (beat_valid),
      .qx_i         (beat_qx),
      .qy_i         (beat_qy),
      .qam_i        (beat_qam),
      .win_log2_i   (rcfg_i.win_log2),
      .act_i        (act_any),
      .los_o        (los_beat),
      .beat_o       (member_beat),
      .first_o      (member_first),
      .last_o       (member_last),
      .close_o      (close),
      .win_px_o     (win_px),
      .win_py_o     (win_py),
      .win_corr_re_o(win_corr_re),
      .win_corr_im_o(win_corr_im),
      .err_mean_o   (err_mean),
      .px_mean_o    (px_mean),
      .py_mean_o    (py_mean),
      .qx_mean_o    (qx_mean),
      .qy_mean_o    (qy_mean),
      .qam_o        (win_qam),
      .qam_all_o    (win_qam_all)
  );

  // ---------------------------------------------------------------------------
  // Tap metrics
  // ---------------------------------------------------------------------------

  logic [NNQ_FILTERS-1:0][GainW-1:0] gain_re;
  logic [NNQ_FILTERS-1:0][GainW-1:0] gain_im;
  logic [      NormW-1:0]            norm;
  logic [  WalkNormW-1:0]            walk_norm;
  logic [    MomentW-1:0]            moment;
  logic [    MomentW-1:0]            moment_abs;
  logic [  NNQ_REV_W-1:0]            rebuild_r;

  nnq_sup_taps u_taps (
      .clk         (clk),
      .rst_n       (rst_n),
      .close_i     (close),
      .tap_bank_i  (tap_bank_i),
      .gain_re_o   (gain_re),
      .gain_im_o   (gain_im),
      .norm_o      (norm),
      .walk_norm_o (walk_norm),
      .moment_o    (moment),
      .moment_abs_o(moment_abs),
      .rebuild_r_o (rebuild_r)
  );

  // ---------------------------------------------------------------------------
  // Ratio tests
  // ---------------------------------------------------------------------------

  logic [RatioW-1:0] corr_mag;
  logic [RatioW-1:0] corr_pow;
  logic [RatioW-1:0] det_mag;
  logic [RatioW-1:0] norm_sq;
  logic              ratio_done;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the assertions only
  logic              ratio_busy;
  // verilator lint_on UNUSEDSIGNAL

  nnq_sup_ratio #(
      .CORR_W(WinCorrW),
      .GAIN_W(GainW),
      .NORM_W(NormW)
  ) u_ratio (
      .clk       (clk),
      .rst_n     (rst_n),
      .close_i   (close),
      .corr_re_i (win_corr_re),
      .corr_im_i (win_corr_im),
      .px_i      (win_px),
      .py_i      (win_py),
      .gain_re_i (gain_re),
      .gain_im_i (gain_im),
      .norm_i    (norm),
      .corr_mag_o(corr_mag),
      .corr_pow_o(corr_pow),
      .det_mag_o (det_mag),
      .norm_sq_o (norm_sq),
      .done_o    (ratio_done),
      .busy_o    (ratio_busy)
  );

  // ---------------------------------------------------------------------------
  // Threshold counts
  // ---------------------------------------------------------------------------

  // The tests 256 |C'|^2 > T_CORR PX' PY', 256 |DET'|^2 < T_DET NRM'^2 and
  // 16 |S1| > T_WALK S0 are solved for the threshold, hence the shifted dividends.
  logic [CountW-1:0] corr_count;
  logic [CountW-1:0] det_count;
  logic [CountW-1:0] walk_count;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the assertions only
  logic [       2:0] count_busy;
  // verilator lint_on UNUSEDSIGNAL

  nnq_sup_quot #(
      .DIVIDEND_W(CorrTestW),
      .DIVISOR_W (RatioW),
      .STRICT    (1'b1)
  ) u_corr_quot (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (ratio_done),
      .dividend_i({corr_mag, 8'd0}),
      .divisor_i (corr_pow),
      .count_o   (corr_count),
      .busy_o    (count_busy[0])
  );

  nnq_sup_quot #(
      .DIVIDEND_W(CorrTestW),
      .DIVISOR_W (RatioW),
      .STRICT    (1'b0)
  ) u_det_quot (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (ratio_done),
      .dividend_i({det_mag, 8'd0}),
      .divisor_i (norm_sq),
      .count_o   (det_count),
      .busy_o    (count_busy[1])
  );

  nnq_sup_quot #(
      .DIVIDEND_W(WalkTestW),
      .DIVISOR_W (WalkNormW),
      .STRICT    (1'b1)
  ) u_walk_quot (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (ratio_done),
      .dividend_i({moment_abs, 4'd0}),
      .divisor_i (walk_norm),
      .count_o   (walk_count),
      .busy_o    (count_busy[2])
  );

  // ---------------------------------------------------------------------------
  // Dispersion tests
  // ---------------------------------------------------------------------------

  logic [MeanDelay-1:0] means_q;
  logic [   CountW-1:0] disp_x_count;
  logic [   CountW-1:0] disp_y_count;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the assertions only
  logic [          1:0] disp_busy;
  // verilator lint_on UNUSEDSIGNAL

  // The window means are settled three cycles after the close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      means_q <= '0;
    end else begin
      means_q <= {means_q[MeanDelay-2:0], close};
    end
  end

  nnq_sup_disp #(
      .LIFT(DispLift)
  ) u_disp_x (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (means_q[MeanDelay-1]),
      .p_mean_i(px_mean),
      .q_mean_i(qx_mean),
      .count_o (disp_x_count),
      .busy_o  (disp_busy[0])
  );

  nnq_sup_disp #(
      .LIFT(DispLift)
  ) u_disp_y (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (means_q[MeanDelay-1]),
      .p_mean_i(py_mean),
      .q_mean_i(qy_mean),
      .count_o (disp_y_count),
      .busy_o  (disp_busy[1])
  );

  // ---------------------------------------------------------------------------
  // Decision error
  // ---------------------------------------------------------------------------

  logic off_grid;
  logic off_grid_keep;

  if (CFG.EN_16QAM) begin : g_grid
    nnq_sup_grid #(
        .CFG(CFG)
    ) u_grid (
        .clk            (clk),
        .rst_n          (rst_n),
        .beat_i         (member_beat),
        .first_i        (member_first),
        .last_i         (member_last),
        .dec_i          (qam_dec_i),
        .err_i          (qam_err_i),
        .valid_i        (qam_valid_i),
        .dec_good_i     (rcfg_i.dec_good),
        .dec_keep_i     (rcfg_i.dec_keep),
        .cr_bypass_i    (rcfg_i.cr_bypass),
        .off_grid_o     (off_grid),
        .off_grid_keep_o(off_grid_keep)
    );
  end else begin : g_no_grid
    // verilator lint_off UNUSEDSIGNAL
    // A build without 16QAM has no window to test
    logic unused_grid;
    assign unused_grid = ^{member_beat, member_first, member_last, qam_dec_i, qam_err_i, qam_valid_i};
    // verilator lint_on UNUSEDSIGNAL

    assign off_grid = 1'b0;
    assign off_grid_keep = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Decisions and actions
  // ---------------------------------------------------------------------------

  nnq_sup_fsm #(
      .NORM_W  (NormW),
      .MOMENT_W(MomentW)
  ) u_fsm (
      .clk            (clk),
      .rst_n          (rst_n),
      .rcfg_i         (rcfg_i),
      .close_i        (close),
      .los_i          (los_beat),
      .err_mean_i     (err_mean),
      .px_mean_i      (px_mean),
      .py_mean_i      (py_mean),
      .norm_i         (norm),
      .moment_i       (moment),
      .rebuild_r_i    (rebuild_r),
      .corr_count_i   (corr_count),
      .det_count_i    (det_count),
      .walk_count_i   (walk_count),
      .disp_x_count_i (disp_x_count),
      .disp_y_count_i (disp_y_count),
      .qam_i          (win_qam),
      .qam_all_i      (win_qam_all),
      .off_grid_i     (off_grid),
      .off_grid_keep_i(off_grid_keep),
      .load_cmd_i     (load_cmd_i),
      .restart_cmd_i  (restart_cmd_i),
      .act_o          (act_o),
      .act_any_o      (act_any),
      .sup_state_o    (sup_state_o),
      .sup_good_o     (sup_good_o),
      .lock_o         (lock_o),
      .events_o       (events_o),
      .sup_err_o      (sup_err_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_counts_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n) u_fsm.decide |-> count_busy == '0 && disp_busy == '0);

  a_prbs_not_driven :
  assert property (@(posedge clk) disable iff (!rst_n) !events_o[NNQ_EVT_PRBS_ERR]);

  if (!CFG.EN_16QAM) begin : g_no_grid_check
    a_no_qam_sums :
    assert property (@(posedge clk) disable iff (!rst_n) !qam_valid_i);
  end
`endif

endmodule
