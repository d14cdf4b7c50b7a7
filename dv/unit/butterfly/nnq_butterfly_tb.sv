// =============================================================================
// nnq_butterfly_tb.sv : flat-port wrapper of the butterfly for cocotb
// =============================================================================

module nnq_butterfly_tb
  import nnq_pkg::*;
#(
    parameter  int unsigned SYMS_PER_CLK = 4,
    localparam int unsigned P            = SYMS_PER_CLK,
    localparam int unsigned S            = 2 * P,
    localparam int unsigned WIN          = S + NNQ_HIST_BF,
    localparam int unsigned TAG_W        = $bits(nnq_tag_t),
    localparam int unsigned TAPS_W       = $bits(nnq_tap_dist_t),
    localparam int unsigned Y_W          = NNQ_POLS * P * $bits(nnq_y_t)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [  NNQ_LANES*S*NNQ_BFI_W-1:0] samples_i,
    input  logic [                  TAG_W-1:0] tag_i,
    input  logic [                 TAPS_W-1:0] taps_i,
    output logic [                    Y_W-1:0] y_o,
    output logic [                  TAG_W-1:0] tag_o,
    output logic [NNQ_LANES*WIN*NNQ_BFI_W-1:0] window_o,
    output logic [                  TAG_W-1:0] window_tag_o
);

  localparam nnq_cfg_t CFG = '{
      SYMS_PER_CLK: SYMS_PER_CLK,
      NUM_TAPS: NNQ_NUM_TAPS,
      GRAD_SYMS: (SYMS_PER_CLK < NNQ_GRAD_MAX) ? SYMS_PER_CLK : NNQ_GRAD_MAX,
      SUBBLOCK: (SYMS_PER_CLK < 8) ? SYMS_PER_CLK : 8,
      EN_16QAM: 1'b1,
      EN_PRBS: 1'b1
  };

  logic          [NNQ_LANES-1:0][  S-1:0][NNQ_BFI_W-1:0] samples;
  nnq_tag_t                                              tag_in;
  nnq_tap_dist_t                                         taps;
  nnq_y_t        [ NNQ_POLS-1:0][  P-1:0]                y;
  nnq_tag_t                                              tag_out;
  logic          [NNQ_LANES-1:0][WIN-1:0][NNQ_BFI_W-1:0] window;
  nnq_tag_t                                              window_tag;

  assign samples      = samples_i;
  assign tag_in       = tag_i;
  assign taps         = taps_i;
  assign y_o          = y;
  assign tag_o        = tag_out;
  assign window_o     = window;
  assign window_tag_o = window_tag;

  nnq_butterfly #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .samples_i   (samples),
      .tag_i       (tag_in),
      .taps_i      (taps),
      .y_o         (y),
      .tag_o       (tag_out),
      .window_o    (window),
      .window_tag_o(window_tag)
  );

endmodule
