// =============================================================================
// nnq_snr_est_tb.sv : SNR estimate wrapper with flat test ports
// =============================================================================

module nnq_snr_est_tb
  import nnq_pkg::*;
#(
    parameter int unsigned SYMS_PER_CLK = 48,
    parameter bit          EN_16QAM     = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Symbol n of polarization p at index p * SYMS_PER_CLK + n
    input logic [NNQ_POLS*SYMS_PER_CLK-1:0][NNQ_SOFT_W-1:0] soft_re,
    input logic [NNQ_POLS*SYMS_PER_CLK-1:0][NNQ_SOFT_W-1:0] soft_im,
    input logic                                             tag_valid,
    input logic                                             tag_fmt,
    input logic [                      7:0]                 qam_scale,
    input logic [                      3:0]                 snr_log2,

    output logic [15:0] snr_x,
    output logic [15:0] snr_y,
    output logic        snr_valid,

    // 16QAM beat sums of X and Y
    output logic [nnq_qam_power_w(SYMS_PER_CLK)-1:0] qam_dec_x,
    output logic [nnq_qam_power_w(SYMS_PER_CLK)-1:0] qam_dec_y,
    output logic [nnq_qam_power_w(SYMS_PER_CLK)-1:0] qam_err_x,
    output logic [nnq_qam_power_w(SYMS_PER_CLK)-1:0] qam_err_y,
    output logic                                     qam_valid
);

  localparam int unsigned P = SYMS_PER_CLK;

  localparam nnq_cfg_t CFG = '{
      SYMS_PER_CLK: SYMS_PER_CLK,
      NUM_TAPS: NNQ_NUM_TAPS,
      GRAD_SYMS: (SYMS_PER_CLK < 8) ? SYMS_PER_CLK : 8,
      SUBBLOCK: (SYMS_PER_CLK < 8) ? SYMS_PER_CLK : 8,
      EN_16QAM: EN_16QAM,
      EN_PRBS: 1'b1
  };

  nnq_soft_t   [NNQ_POLS-1:0][P-1:0] symbols;
  nnq_tag_t                          tag;
  logic signed [NNQ_POLS-1:0][ 15:0] snr;

  logic [NNQ_POLS-1:0][nnq_qam_power_w(P)-1:0] qam_dec;
  logic [NNQ_POLS-1:0][nnq_qam_power_w(P)-1:0] qam_err;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_pol
    for (genvar n = 0; n < P; n++) begin : g_sym
      assign symbols[pol][n].re = soft_re[pol*P+n];
      assign symbols[pol][n].im = soft_im[pol*P+n];
    end
  end

  always_comb begin
    tag       = '0;
    tag.valid = tag_valid;
    tag.fmt   = nnq_fmt_e'(tag_fmt);
  end

  nnq_snr_est #(
      .CFG(CFG)
  ) u_snr (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_i     (symbols),
      .tag_i      (tag),
      .qam_scale_i(qam_scale),
      .snr_log2_i (snr_log2),
      .snr_o      (snr),
      .snr_valid_o(snr_valid),
      .qam_dec_o  (qam_dec),
      .qam_err_o  (qam_err),
      .qam_valid_o(qam_valid)
  );

  assign snr_x = snr[NNQ_POLS-2];
  assign snr_y = snr[NNQ_POLS-1];

  assign qam_dec_x = qam_dec[NNQ_POL_X];
  assign qam_dec_y = qam_dec[NNQ_POL_Y];
  assign qam_err_x = qam_err[NNQ_POL_X];
  assign qam_err_y = qam_err[NNQ_POL_Y];

endmodule
