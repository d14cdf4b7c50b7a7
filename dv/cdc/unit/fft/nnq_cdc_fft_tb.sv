// =============================================================================
// nnq_cdc_fft_tb.sv : flat-port wrapper of both transforms for cocotb
// =============================================================================

module nnq_cdc_fft_tb
  import nnq_cdc_pkg::*;
#(
    parameter  int unsigned  FFT_SIZE = 32,
    localparam int unsigned  N        = FFT_SIZE,
    localparam int unsigned  H        = N / 2,
    localparam nnq_cdc_cfg_t CFG      = '{FFT_SIZE: FFT_SIZE},
    localparam int unsigned  TAG_W    = $bits(nnq_cdc_tag_t),
    localparam int unsigned  FRAME_W  = TAG_W + NNQ_CDC_POLS * H * $bits(nnq_cdc_smp_t),
    localparam int unsigned  HALF_W   = TAG_W + NNQ_CDC_POLS * H * $bits(nnq_cdc_spec_t),
    localparam int unsigned  BLOCK_W  = TAG_W + NNQ_CDC_POLS * N * $bits(nnq_cdc_spec_t)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [FRAME_W-1:0] fft_half_i,
    output logic [ HALF_W-1:0] fft_half_o,
    output logic [  TAG_W-1:0] fft_tag_o,
    input  logic [ HALF_W-1:0] ifft_half_i,
    output logic [BLOCK_W-1:0] ifft_block_o,
    output logic [  TAG_W-1:0] ifft_tag_o
);

  typedef struct packed {
    nnq_cdc_tag_t                           tag;
    nnq_cdc_smp_t [NNQ_CDC_POLS-1:0][H-1:0] points;
  } frame_half_t;

  typedef struct packed {
    nnq_cdc_tag_t                            tag;
    nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][H-1:0] points;
  } spec_half_t;

  typedef struct packed {
    nnq_cdc_tag_t                            tag;
    nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][N-1:0] points;
  } time_block_t;

  frame_half_t frame_half;
  spec_half_t  spectrum;
  spec_half_t  product;
  time_block_t time_block;

  assign frame_half   = fft_half_i;
  assign fft_half_o   = spectrum;
  assign product      = ifft_half_i;
  assign ifft_block_o = time_block;

  // Tags on ports of their own, so the testbench reads a wide bus only when it is valid
  assign fft_tag_o    = spectrum.tag;
  assign ifft_tag_o   = time_block.tag;

  nnq_cdc_fft #(
      .CFG         (CFG),
      .frame_half_t(frame_half_t),
      .spec_half_t (spec_half_t)
  ) u_fft (
      .clk   (clk),
      .rst_n (rst_n),
      .half_i(frame_half),
      .half_o(spectrum)
  );

  nnq_cdc_ifft #(
      .CFG         (CFG),
      .spec_half_t (spec_half_t),
      .time_block_t(time_block_t)
  ) u_ifft (
      .clk    (clk),
      .rst_n  (rst_n),
      .half_i (product),
      .block_o(time_block)
  );

endmodule
