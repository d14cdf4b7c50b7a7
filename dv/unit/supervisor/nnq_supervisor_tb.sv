// =============================================================================
// nnq_supervisor_tb.sv : flat-port harness of the supervisor
// =============================================================================

`ifndef NNQ_BUILD
`define NNQ_BUILD NNQ_CFG_DEFAULT
`endif

module nnq_supervisor_tb
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = nnq_pkg::`NNQ_BUILD,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned QamW = nnq_qam_power_w(P)
) (
    input logic clk,
    input logic rst_n,

    input logic [NNQ_POLS*P*$bits(nnq_y_t)-1:0] y_i,
    input logic                                 y_valid_i,
    input logic [    $bits(nnq_grad_pos_t)-1:0] y_grad_pos_i,
    input logic                                 e_valid_i,
    input logic                                 e_hold_i,
    input logic                                 e_los_i,
    input logic [             NNQ_ERRPOW_W-1:0] err_pow_i,
    input logic [     $bits(nnq_tap_set_t)-1:0] tap_bank_i,
    input logic [                          3:0] tag_rest_i,
    input logic                                 load_cmd_i,
    input logic                                 restart_cmd_i,

    input logic [QamW-1:0] qam_dec_x_i,
    input logic [QamW-1:0] qam_dec_y_i,
    input logic [QamW-1:0] qam_err_x_i,
    input logic [QamW-1:0] qam_err_y_i,
    input logic            qam_valid_i,

    input logic [                  3:0] win_log2_i,
    input logic                         auto_en_i,
    input logic [                  3:0] lock_count_i,
    input logic [                 15:0] acq_timeout_i,
    input logic [                 31:0] lock_th_i,
    input logic [                 31:0] unlock_th_i,
    input logic [                  7:0] t_corr_i,
    input logic [                  7:0] t_det_i,
    input logic [                  7:0] t_walk_i,
    input logic [                 27:0] norm_max_i,
    input logic [                 27:0] norm_min_i,
    input logic [                 31:0] pwr_min_i,
    input logic [                 31:0] disp_lim_i,
    input logic [                 15:0] dec_lim_i,
    input logic                         cr_bypass_i,
    input logic [$bits(nnq_rcfg_t)-1:0] rcfg_rest_i,

    output logic                 act_restart_o,
    output logic                 act_rebuild_o,
    output logic [NNQ_REV_W-1:0] act_rebuild_r_o,
    output logic                 act_recenter_o,
    output logic                 act_recenter_up_o,
    output logic [          2:0] sup_state_o,
    output logic                 sup_good_o,
    output logic                 lock_o,
    output logic [NNQ_EVT_W-1:0] events_o,
    output logic [         31:0] sup_err_o,

    output logic [7:0] build_p_o,
    output logic [7:0] build_g_o,
    output logic       build_qam_o
);

  nnq_rcfg_t      rcfg;
  nnq_tag_t       y_tag;
  nnq_tag_t       e_tag;
  nnq_sup_act_t   act;
  nnq_sup_state_e sup_state;

  // Fields the unit ignores are driven with noise
  always_comb begin
    rcfg                 = nnq_rcfg_t'(rcfg_rest_i);
    rcfg.win_log2        = win_log2_i;
    rcfg.auto_en         = auto_en_i;
    rcfg.lock_count      = lock_count_i;
    rcfg.acq_timeout     = acq_timeout_i;
    rcfg.lock_th         = lock_th_i;
    rcfg.unlock_th       = unlock_th_i;
    rcfg.t_corr          = t_corr_i;
    rcfg.t_det           = t_det_i;
    rcfg.t_walk          = t_walk_i;
    rcfg.norm_max        = norm_max_i;
    rcfg.norm_min        = norm_min_i;
    rcfg.pwr_min         = pwr_min_i;
    rcfg.disp_good_qpsk  = disp_lim_i[7:0];
    rcfg.disp_keep_qpsk  = disp_lim_i[15:8];
    rcfg.disp_good_16qam = disp_lim_i[23:16];
    rcfg.disp_keep_16qam = disp_lim_i[31:24];
    rcfg.dec_good        = dec_lim_i[7:0];
    rcfg.dec_keep        = dec_lim_i[15:8];
    rcfg.cr_bypass       = cr_bypass_i;

    y_tag                = '0;
    y_tag.valid          = y_valid_i;
    y_tag.first          = tag_rest_i[0];
    y_tag.fmt            = nnq_fmt_e'(tag_rest_i[1]);
    y_tag.phase          = tag_rest_i[2];
    y_tag.slip           = nnq_slip_e'(tag_rest_i[3:2]);
    y_tag.grad_pos       = y_grad_pos_i;

    e_tag                = '0;
    e_tag.valid          = e_valid_i;
    e_tag.first          = tag_rest_i[3];
    e_tag.fmt            = nnq_fmt_e'(tag_rest_i[2]);
    e_tag.phase          = tag_rest_i[1];
    e_tag.slip           = nnq_slip_e'(tag_rest_i[1:0]);
    e_tag.grad_pos       = ~y_grad_pos_i;
    e_tag.hold           = e_hold_i;
    e_tag.los            = e_los_i;
  end

  nnq_supervisor #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rcfg_i       (rcfg),
      .y_i          (y_i),
      .y_tag_i      (y_tag),
      .e_tag_i      (e_tag),
      .err_pow_i    (err_pow_i),
      .tap_bank_i   (tap_bank_i),
      .load_cmd_i   (load_cmd_i),
      .restart_cmd_i(restart_cmd_i),
      .qam_dec_i    ({qam_dec_y_i, qam_dec_x_i}),
      .qam_err_i    ({qam_err_y_i, qam_err_x_i}),
      .qam_valid_i  (qam_valid_i),
      .act_o        (act),
      .sup_state_o  (sup_state),
      .sup_good_o   (sup_good_o),
      .lock_o       (lock_o),
      .events_o     (events_o),
      .sup_err_o    (sup_err_o)
  );

  assign act_restart_o     = act.restart;
  assign act_rebuild_o     = act.rebuild;
  assign act_rebuild_r_o   = act.rebuild_r;
  assign act_recenter_o    = act.recenter;
  assign act_recenter_up_o = act.recenter_up;
  assign sup_state_o       = sup_state;

  assign build_p_o         = 8'(P);
  assign build_g_o         = 8'(CFG.GRAD_SYMS);
  assign build_qam_o       = CFG.EN_16QAM;

endmodule
