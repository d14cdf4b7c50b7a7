// =============================================================================
// nnq_regs_tb.sv : register file wrapper with flat test ports
// =============================================================================

module nnq_regs_tb
  import nnq_pkg::*;
#(
    parameter int unsigned SYMS_PER_CLK = 48,
    parameter int unsigned GRAD_SYMS    = 8,
    parameter int unsigned SUBBLOCK     = 8,
    parameter bit          EN_16QAM     = 1'b1,
    parameter bit          EN_PRBS      = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic [  NNQ_APB_AW-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  NNQ_APB_DW-1:0] pwdata,
    input  logic [NNQ_APB_DW/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  NNQ_APB_DW-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    input  logic adc_valid,
    output logic cfg_activated,

    // Active configuration, field by field
    output logic                                   cfg_fmt,
    output logic                                   cfg_freeze,
    output logic                                   cfg_cr_bypass,
    output logic                                   cfg_leak_en,
    output logic                                   cfg_dc_en,
    output logic                                   cfg_agc_en,
    output logic                                   cfg_freq_en,
    output logic [ NNQ_SHIFT_W-1:0]                cfg_dc_shift,
    output logic [ NNQ_SHIFT_W-1:0]                cfg_agc_shift,
    output logic [  NNQ_GAIN_W-1:0]                cfg_agc_gain,
    output logic [            15:0]                cfg_agc_target,
    output logic [            15:0]                cfg_los_floor,
    output logic [            15:0]                cfg_los_count,
    output logic [  NNQ_SKEW_W-1:0]                cfg_skew_xi,
    output logic [  NNQ_SKEW_W-1:0]                cfg_skew_xq,
    output logic [  NNQ_SKEW_W-1:0]                cfg_skew_yi,
    output logic [  NNQ_SKEW_W-1:0]                cfg_skew_yq,
    output logic [ NNQ_SHIFT_W-1:0]                cfg_step_acq,
    output logic [ NNQ_SHIFT_W-1:0]                cfg_step_trk,
    output logic [ NNQ_SHIFT_W-1:0]                cfg_leak_shift,
    output logic [    NNQ_R2_W-1:0]                cfg_r2_qpsk,
    output logic [    NNQ_R2_W-1:0]                cfg_r2_16qam,
    output logic [    NNQ_R2_W-1:0]                cfg_rde_r1,
    output logic [    NNQ_R2_W-1:0]                cfg_rde_r2,
    output logic [    NNQ_R2_W-1:0]                cfg_rde_r3,
    output logic [    NNQ_R2_W-1:0]                cfg_rde_th12,
    output logic [    NNQ_R2_W-1:0]                cfg_rde_th23,
    output logic [NNQ_GRAD_MAX-1:0][NNQ_POS_W-1:0] cfg_grad_pos,
    output logic [             3:0]                cfg_freq_shift,
    output logic [             7:0]                cfg_qam_scale,
    output logic [             3:0]                cfg_win_log2,
    output logic                                   cfg_auto_en,
    output logic [             3:0]                cfg_lock_count,
    output logic [            15:0]                cfg_acq_timeout,
    output logic [            31:0]                cfg_lock_th,
    output logic [            31:0]                cfg_unlock_th,
    output logic [             7:0]                cfg_t_corr,
    output logic [             7:0]                cfg_t_det,
    output logic [             7:0]                cfg_t_walk,
    output logic [            27:0]                cfg_norm_max,
    output logic [            27:0]                cfg_norm_min,
    output logic [            31:0]                cfg_pwr_min,
    output logic [             7:0]                cfg_disp_good_qpsk,
    output logic [             7:0]                cfg_disp_keep_qpsk,
    output logic [             7:0]                cfg_disp_good_16qam,
    output logic [             7:0]                cfg_disp_keep_16qam,
    output logic [             7:0]                cfg_dec_good,
    output logic [             7:0]                cfg_dec_keep,
    output logic [             3:0]                cfg_snr_log2,
    output logic                                   cfg_ted_en,
    output logic [ NNQ_SHIFT_W-1:0]                cfg_kp_shift,
    output logic [ NNQ_SHIFT_W-1:0]                cfg_ki_shift,
    output logic [             1:0]                cfg_prbs_poly,
    output logic                                   cfg_prbs_inv,

    // Tap bank, tap k of filter f at index 15 f + k
    input  logic [NNQ_FILTERS*NNQ_NUM_TAPS-1:0][NNQ_TAP_W-1:0] bank_re,
    input  logic [NNQ_FILTERS*NNQ_NUM_TAPS-1:0][NNQ_TAP_W-1:0] bank_im,
    input  logic                                               bank_phase,
    output logic [NNQ_FILTERS*NNQ_NUM_TAPS-1:0][NNQ_TAP_W-1:0] load_re,
    output logic [NNQ_FILTERS*NNQ_NUM_TAPS-1:0][NNQ_TAP_W-1:0] load_im,
    output logic                                               load_phase,
    output logic                                               load_req,
    output logic                                               load_cmd,
    output logic                                               restart_cmd,

    input  logic [          2:0] sup_state,
    input  logic                 lock,
    input  logic                 los,
    input  logic [NNQ_EVT_W-1:0] events,
    input  logic [         31:0] sup_err,
    output logic                 irq,

    // Monitors and timing loop
    input  logic [         15:0] snr_x,
    input  logic [         15:0] snr_y,
    input  logic                 snr_valid,
    input  logic [NNQ_TED_W-1:0] ted_word,
    input  logic [         31:0] ted_integ,
    input  logic [ NNQ_POLS-1:0] prbs_sync,
    input  logic [         31:0] prbs_count_x,
    input  logic [         31:0] prbs_count_y,
    output logic [ NNQ_POLS-1:0] prbs_clear
);

  localparam nnq_cfg_t CFG = '{
      SYMS_PER_CLK: SYMS_PER_CLK,
      NUM_TAPS: NNQ_NUM_TAPS,
      GRAD_SYMS: GRAD_SYMS,
      SUBBLOCK: SUBBLOCK,
      EN_16QAM: EN_16QAM,
      EN_PRBS: EN_PRBS
  };

  nnq_apb_req_t apb_req;
  nnq_apb_rsp_t apb_rsp;
  nnq_rcfg_t    rcfg;
  nnq_tap_set_t bank;
  nnq_tap_set_t load_set;

  assign apb_req.paddr   = paddr;
  assign apb_req.psel    = psel;
  assign apb_req.penable = penable;
  assign apb_req.pwrite  = pwrite;
  assign apb_req.pwdata  = pwdata;
  assign apb_req.pstrb   = pstrb;
  assign apb_req.pprot   = pprot;
  assign prdata          = apb_rsp.prdata;
  assign pready          = apb_rsp.pready;
  assign pslverr         = apb_rsp.pslverr;

  for (genvar f = 0; f < NNQ_FILTERS; f++) begin : g_filter
    for (genvar k = 0; k < NNQ_NUM_TAPS; k++) begin : g_tap
      assign bank.taps[f][k].re        = bank_re[f*NNQ_NUM_TAPS+k];
      assign bank.taps[f][k].im        = bank_im[f*NNQ_NUM_TAPS+k];
      assign load_re[f*NNQ_NUM_TAPS+k] = load_set.taps[f][k].re;
      assign load_im[f*NNQ_NUM_TAPS+k] = load_set.taps[f][k].im;
    end
  end
  assign bank.phase = bank_phase;
  assign load_phase = load_set.phase;

  nnq_regs #(
      .CFG      (CFG),
      .apb_req_t(nnq_apb_req_t),
      .apb_rsp_t(nnq_apb_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_i          (apb_req),
      .apb_o          (apb_rsp),
      .adc_valid_i    (adc_valid),
      .rcfg_o         (rcfg),
      .cfg_activated_o(cfg_activated),
      .tap_bank_i     (bank),
      .load_set_o     (load_set),
      .load_req_o     (load_req),
      .load_cmd_o     (load_cmd),
      .restart_cmd_o  (restart_cmd),
      .sup_state_i    (nnq_sup_state_e'(sup_state)),
      .lock_i         (lock),
      .los_i          (los),
      .events_i       (events),
      .sup_err_i      (sup_err),
      .irq_o          (irq),
      .snr_i          ({snr_y, snr_x}),
      .snr_valid_i    (snr_valid),
      .ted_word_i     (ted_word),
      .ted_integ_i    (ted_integ),
      .prbs_sync_i    (prbs_sync),
      .prbs_count_i   ({prbs_count_y, prbs_count_x}),
      .prbs_clear_o   (prbs_clear)
  );

  assign cfg_fmt             = rcfg.fmt;
  assign cfg_freeze          = rcfg.freeze;
  assign cfg_cr_bypass       = rcfg.cr_bypass;
  assign cfg_leak_en         = rcfg.leak_en;
  assign cfg_dc_en           = rcfg.dc_en;
  assign cfg_agc_en          = rcfg.agc_en;
  assign cfg_freq_en         = rcfg.freq_en;
  assign cfg_dc_shift        = rcfg.dc_shift;
  assign cfg_agc_shift       = rcfg.agc_shift;
  assign cfg_agc_gain        = rcfg.agc_gain;
  assign cfg_agc_target      = rcfg.agc_target;
  assign cfg_los_floor       = rcfg.los_floor;
  assign cfg_los_count       = rcfg.los_count;
  assign cfg_skew_xi         = rcfg.skew[NNQ_LANE_XI];
  assign cfg_skew_xq         = rcfg.skew[NNQ_LANE_XQ];
  assign cfg_skew_yi         = rcfg.skew[NNQ_LANE_YI];
  assign cfg_skew_yq         = rcfg.skew[NNQ_LANE_YQ];
  assign cfg_step_acq        = rcfg.step_acq;
  assign cfg_step_trk        = rcfg.step_trk;
  assign cfg_leak_shift      = rcfg.leak_shift;
  assign cfg_r2_qpsk         = rcfg.r2_qpsk;
  assign cfg_r2_16qam        = rcfg.r2_16qam;
  assign cfg_rde_r1          = rcfg.rde_r1;
  assign cfg_rde_r2          = rcfg.rde_r2;
  assign cfg_rde_r3          = rcfg.rde_r3;
  assign cfg_rde_th12        = rcfg.rde_th12;
  assign cfg_rde_th23        = rcfg.rde_th23;
  assign cfg_grad_pos        = rcfg.grad_pos;
  assign cfg_freq_shift      = rcfg.freq_shift;
  assign cfg_qam_scale       = rcfg.qam_scale;
  assign cfg_win_log2        = rcfg.win_log2;
  assign cfg_auto_en         = rcfg.auto_en;
  assign cfg_lock_count      = rcfg.lock_count;
  assign cfg_acq_timeout     = rcfg.acq_timeout;
  assign cfg_lock_th         = rcfg.lock_th;
  assign cfg_unlock_th       = rcfg.unlock_th;
  assign cfg_t_corr          = rcfg.t_corr;
  assign cfg_t_det           = rcfg.t_det;
  assign cfg_t_walk          = rcfg.t_walk;
  assign cfg_norm_max        = rcfg.norm_max;
  assign cfg_norm_min        = rcfg.norm_min;
  assign cfg_pwr_min         = rcfg.pwr_min;
  assign cfg_disp_good_qpsk  = rcfg.disp_good_qpsk;
  assign cfg_disp_keep_qpsk  = rcfg.disp_keep_qpsk;
  assign cfg_disp_good_16qam = rcfg.disp_good_16qam;
  assign cfg_disp_keep_16qam = rcfg.disp_keep_16qam;
  assign cfg_dec_good        = rcfg.dec_good;
  assign cfg_dec_keep        = rcfg.dec_keep;
  assign cfg_snr_log2        = rcfg.snr_log2;
  assign cfg_ted_en          = rcfg.ted_en;
  assign cfg_kp_shift        = rcfg.kp_shift;
  assign cfg_ki_shift        = rcfg.ki_shift;
  assign cfg_prbs_poly       = rcfg.prbs_poly;
  assign cfg_prbs_inv        = rcfg.prbs_inv;

endmodule
