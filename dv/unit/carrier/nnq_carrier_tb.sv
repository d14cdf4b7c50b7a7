// =============================================================================
// nnq_carrier_tb.sv : flat-port wrapper of carrier recovery for cocotb
// =============================================================================

module nnq_carrier_tb
  import nnq_pkg::*;
#(
    parameter  int unsigned SYMS_PER_CLK = 4,
    parameter  int unsigned SUBBLOCK     = 4,
    parameter  bit          EN_16QAM     = 1'b1,
    localparam int unsigned P            = SYMS_PER_CLK,
    localparam int unsigned TAG_W        = $bits(nnq_tag_t),
    localparam int unsigned Y_W          = NNQ_POLS * P * $bits(nnq_y_t),
    localparam int unsigned SOFT_W       = NNQ_POLS * P * $bits(nnq_soft_t)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [     Y_W-1:0] y_i,
    input  logic [   TAG_W-1:0] tag_i,
    input  logic                restart_i,
    input  logic                track_i,
    input  logic                freq_en_i,
    input  logic [         3:0] freq_shift_i,
    input  logic [         7:0] qam_scale_i,
    input  logic                cr_bypass_i,
    input  logic [NNQ_R2_W-1:0] rde_th12_i,
    input  logic [NNQ_R2_W-1:0] rde_th23_i,
    output logic [  SOFT_W-1:0] soft_o,
    output logic [   TAG_W-1:0] tag_o
);

  localparam nnq_cfg_t CFG = '{
      SYMS_PER_CLK: SYMS_PER_CLK,
      NUM_TAPS: NNQ_NUM_TAPS,
      GRAD_SYMS: (SYMS_PER_CLK < NNQ_GRAD_MAX) ? SYMS_PER_CLK : NNQ_GRAD_MAX,
      SUBBLOCK: SUBBLOCK,
      EN_16QAM: EN_16QAM,
      EN_PRBS: 1'b1
  };

  nnq_y_t    [NNQ_POLS-1:0][P-1:0] y;
  nnq_soft_t [NNQ_POLS-1:0][P-1:0] soft_beat;
  nnq_tag_t                        tag_in;
  nnq_tag_t                        tag_out;
  nnq_rcfg_t                       rcfg;

  assign y      = y_i;
  assign tag_in = tag_i;
  assign soft_o = soft_beat;
  assign tag_o  = tag_out;

  always_comb begin
    rcfg            = '0;
    rcfg.freq_en    = freq_en_i;
    rcfg.freq_shift = freq_shift_i;
    rcfg.qam_scale  = qam_scale_i;
    rcfg.cr_bypass  = cr_bypass_i;
    rcfg.rde_th12   = rde_th12_i;
    rcfg.rde_th23   = rde_th23_i;
  end

  nnq_carrier #(
      .CFG(CFG)
  ) u_carrier (
      .clk        (clk),
      .rst_n      (rst_n),
      .y_i        (y),
      .tag_i      (tag_in),
      .restart_i  (restart_i),
      .sup_state_i(track_i ? NNQ_SUP_TRACK : NNQ_SUP_ACQUIRE),
      .rcfg_i     (rcfg),
      .soft_o     (soft_beat),
      .tag_o      (tag_out)
  );

endmodule
