// =============================================================================
// nnq_tap_update_tb.sv : flat-port harness of the tap update unit
// =============================================================================

`ifndef NNQ_BUILD
`define NNQ_BUILD NNQ_CFG_DEFAULT
`endif

module nnq_tap_update_tb
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = nnq_pkg::`NNQ_BUILD,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned S = 2 * P,
    localparam int unsigned G = CFG.GRAD_SYMS
) (
    input logic clk,
    input logic rst_n,

    input logic [NNQ_LANES*(S+NNQ_HIST_BF)*NNQ_BFI_W-1:0] window_i,
    input logic                                           wtag_valid_i,
    input logic                                           wtag_hold_i,
    input logic                                           wtag_phase_i,
    input logic [              $bits(nnq_grad_pos_t)-1:0] wtag_grad_pos_i,
    input logic [          NNQ_POLS*G*$bits(nnq_e_t)-1:0] e_i,
    input logic                                           etag_valid_i,
    input logic                                           etag_hold_i,
    input logic                                           etag_phase_i,
    input logic [              $bits(nnq_grad_pos_t)-1:0] etag_grad_pos_i,
    input logic [                                    3:0] tag_rest_i,

    input logic [$bits(nnq_rcfg_t)-1:0] rcfg_rest_i,
    input logic                         freeze_i,
    input logic                         leak_en_i,
    input logic [      NNQ_SHIFT_W-1:0] leak_shift_i,
    input logic [      NNQ_SHIFT_W-1:0] step_acq_i,
    input logic [      NNQ_SHIFT_W-1:0] step_trk_i,
    input logic [                  2:0] sup_state_i,

    input logic                            act_restart_i,
    input logic                            act_rebuild_i,
    input logic [           NNQ_REV_W-1:0] act_rebuild_r_i,
    input logic                            act_recenter_i,
    input logic                            act_recenter_up_i,
    input logic                            load_req_i,
    input logic [$bits(nnq_tap_set_t)-1:0] load_set_i,

    output logic [ $bits(nnq_tap_set_t)-1:0] bank_o,
    output logic [$bits(nnq_tap_dist_t)-1:0] dist_o,

    output logic [7:0] build_p_o,
    output logic [7:0] build_g_o
);

  nnq_tag_t                                                        window_tag;
  nnq_tag_t                                                        e_tag;
  nnq_rcfg_t                                                       rcfg;
  nnq_tap_set_t                                                    bank;
  nnq_tap_dist_t                                                   dist_set;
  nnq_sup_act_t                                                    act;

  logic          [NNQ_LANES-1:0][S+NNQ_HIST_BF-1:0][NNQ_BFI_W-1:0] window;
  nnq_e_t        [ NNQ_POLS-1:0][            G-1:0]                e;

  // Tag fields the unit ignores are driven with noise from tag_rest_i
  always_comb begin
    window_tag          = '0;
    window_tag.valid    = wtag_valid_i;
    window_tag.hold     = wtag_hold_i;
    window_tag.los      = wtag_hold_i;
    window_tag.first    = tag_rest_i[0];
    window_tag.fmt      = nnq_fmt_e'(tag_rest_i[1]);
    window_tag.slip     = nnq_slip_e'(tag_rest_i[3:2]);
    window_tag.phase    = wtag_phase_i;
    window_tag.grad_pos = wtag_grad_pos_i;

    e_tag               = '0;
    e_tag.valid         = etag_valid_i;
    e_tag.hold          = etag_hold_i;
    e_tag.los           = etag_hold_i;
    e_tag.first         = tag_rest_i[1];
    e_tag.fmt           = nnq_fmt_e'(tag_rest_i[0]);
    e_tag.slip          = nnq_slip_e'(tag_rest_i[3:2]);
    e_tag.phase         = etag_phase_i;
    e_tag.grad_pos      = etag_grad_pos_i;

    rcfg                = nnq_rcfg_t'(rcfg_rest_i);
    rcfg.freeze         = freeze_i;
    rcfg.leak_en        = leak_en_i;
    rcfg.leak_shift     = leak_shift_i;
    rcfg.step_acq       = step_acq_i;
    rcfg.step_trk       = step_trk_i;

    act.restart         = act_restart_i;
    act.rebuild         = act_rebuild_i;
    act.rebuild_r       = act_rebuild_r_i;
    act.recenter        = act_recenter_i;
    act.recenter_up     = act_recenter_up_i;
  end

  assign window = window_i;
  assign e      = e_i;

  // The butterfly sends the window tag from a register, one clock after its
  // window
  nnq_tag_t window_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_tag_q <= '0;
    end else begin
      window_tag_q <= window_tag;
    end
  end

  nnq_tap_update #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_i    (window),
      .window_tag_i(window_tag_q),
      .e_i         (e),
      .e_tag_i     (e_tag),
      .rcfg_i      (rcfg),
      .sup_state_i (nnq_sup_state_e'(sup_state_i)),
      .act_i       (act),
      .load_req_i  (load_req_i),
      .load_set_i  (nnq_tap_set_t'(load_set_i)),
      .bank_o      (bank),
      .dist_o      (dist_set)
  );

  assign bank_o    = bank;
  assign dist_o    = dist_set;
  assign build_p_o = 8'(P);
  assign build_g_o = 8'(G);

endmodule
