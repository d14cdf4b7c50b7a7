// =============================================================================
// nnq_error_tb.sv : flat-port harness of the error unit
// =============================================================================

`ifndef NNQ_BUILD
`define NNQ_BUILD NNQ_CFG_DEFAULT
`endif

module nnq_error_tb
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = nnq_pkg::`NNQ_BUILD,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned G = CFG.GRAD_SYMS
) (
    input logic clk,
    input logic rst_n,

    input logic [NNQ_POLS*P*$bits(nnq_y_t)-1:0] y_i,
    input logic                                 tag_valid_i,
    input logic                                 tag_first_i,
    input logic                                 tag_fmt_i,
    input logic                                 tag_phase_i,
    input logic [                          1:0] tag_slip_i,
    input logic [    $bits(nnq_grad_pos_t)-1:0] tag_grad_pos_i,
    input logic [        $bits(nnq_rcfg_t)-1:0] rcfg_rest_i,
    input logic [                 NNQ_R2_W-1:0] r2_qpsk_i,
    input logic [                 NNQ_R2_W-1:0] r2_16qam_i,
    input logic [                 NNQ_R2_W-1:0] rde_r1_i,
    input logic [                 NNQ_R2_W-1:0] rde_r2_i,
    input logic [                 NNQ_R2_W-1:0] rde_r3_i,
    input logic [                 NNQ_R2_W-1:0] rde_th12_i,
    input logic [                 NNQ_R2_W-1:0] rde_th23_i,
    input logic [                          2:0] sup_state_i,
    input logic                                 sup_good_i,

    output logic [NNQ_POLS*G*$bits(nnq_e_t)-1:0] e_o,
    output logic                                 tag_valid_o,
    output logic                                 tag_first_o,
    output logic                                 tag_fmt_o,
    output logic                                 tag_phase_o,
    output logic [                          1:0] tag_slip_o,
    output logic [    $bits(nnq_grad_pos_t)-1:0] tag_grad_pos_o,
    output logic [             NNQ_ERRPOW_W-1:0] err_pow_o,

    output logic [7:0] build_p_o,
    output logic [7:0] build_g_o,
    output logic       build_16qam_o
);

  nnq_tag_t                        tag_in;
  nnq_tag_t                        tag_out;
  nnq_rcfg_t                       rcfg;
  nnq_y_t    [NNQ_POLS-1:0][P-1:0] y;
  nnq_e_t    [NNQ_POLS-1:0][G-1:0] e;

  always_comb begin
    tag_in          = '0;
    tag_in.valid    = tag_valid_i;
    tag_in.first    = tag_first_i;
    tag_in.fmt      = nnq_fmt_e'(tag_fmt_i);
    tag_in.phase    = tag_phase_i;
    tag_in.slip     = nnq_slip_e'(tag_slip_i);
    tag_in.grad_pos = tag_grad_pos_i;

    rcfg            = nnq_rcfg_t'(rcfg_rest_i);
    rcfg.r2_qpsk    = r2_qpsk_i;
    rcfg.r2_16qam   = r2_16qam_i;
    rcfg.rde_r1     = rde_r1_i;
    rcfg.rde_r2     = rde_r2_i;
    rcfg.rde_r3     = rde_r3_i;
    rcfg.rde_th12   = rde_th12_i;
    rcfg.rde_th23   = rde_th23_i;
  end

  assign y = y_i;

  nnq_error #(
      .CFG(CFG)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .y_i        (y),
      .tag_i      (tag_in),
      .rcfg_i     (rcfg),
      .sup_state_i(nnq_sup_state_e'(sup_state_i)),
      .sup_good_i (sup_good_i),
      .e_o        (e),
      .tag_o      (tag_out),
      .err_pow_o  (err_pow_o)
  );

  assign e_o            = e;
  assign tag_valid_o    = tag_out.valid;
  assign tag_first_o    = tag_out.first;
  assign tag_fmt_o      = tag_out.fmt;
  assign tag_phase_o    = tag_out.phase;
  assign tag_slip_o     = tag_out.slip;
  assign tag_grad_pos_o = tag_out.grad_pos;

  assign build_p_o      = 8'(P);
  assign build_g_o      = 8'(G);
  assign build_16qam_o  = CFG.EN_16QAM;

endmodule
