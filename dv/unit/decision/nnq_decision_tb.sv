// =============================================================================
// nnq_decision_tb.sv : decision unit wrapper with flat test ports
// =============================================================================

module nnq_decision_tb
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
    input logic [     $bits(nnq_tag_t)-2:0]                 tag_rest,

    // Every configuration field but QAM_SCALE is driven with noise
    input logic [$bits(nnq_rcfg_t)-1:0] rcfg_noise,
    input logic [                  7:0] qam_scale,

    output logic                                             out_valid,
    output logic [NNQ_POLS*SYMS_PER_CLK-1:0][NNQ_SOFT_W-1:0] out_re,
    output logic [NNQ_POLS*SYMS_PER_CLK-1:0][NNQ_SOFT_W-1:0] out_im,
    output logic [NNQ_POLS*SYMS_PER_CLK-1:0][NNQ_BITS_W-1:0] out_bits,
    output logic                                             next_valid,
    output logic [NNQ_POLS*SYMS_PER_CLK-1:0][NNQ_BITS_W-1:0] next_bits
);

  localparam int unsigned P = SYMS_PER_CLK;

  localparam nnq_cfg_t CFG = '{
      SYMS_PER_CLK: SYMS_PER_CLK,
      NUM_TAPS: NNQ_NUM_TAPS,
      GRAD_SYMS: 4,
      SUBBLOCK: 4,
      EN_16QAM: EN_16QAM,
      EN_PRBS: 1'b1
  };

  typedef struct packed {
    logic                                       valid;
    nnq_soft_t [NNQ_POLS-1:0][P-1:0]            symbols;
    logic [NNQ_POLS-1:0][P-1:0][NNQ_BITS_W-1:0] bits;
  } out_beat_t;

  nnq_soft_t [NNQ_POLS-1:0][P-1:0]                 symbols_in;
  nnq_tag_t                                        tag;
  nnq_rcfg_t                                       rcfg;
  out_beat_t                                       out_beat;
  logic      [NNQ_POLS-1:0][P-1:0][NNQ_BITS_W-1:0] beat_next_bits;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_pol
    for (genvar n = 0; n < P; n++) begin : g_sym
      assign symbols_in[pol][n].re = soft_re[pol*P+n];
      assign symbols_in[pol][n].im = soft_im[pol*P+n];
      assign out_re[pol*P+n]       = out_beat.symbols[pol][n].re;
      assign out_im[pol*P+n]       = out_beat.symbols[pol][n].im;
      assign out_bits[pol*P+n]     = out_beat.bits[pol][n];
      assign next_bits[pol*P+n]    = beat_next_bits[pol][n];
    end
  end

  always_comb begin
    tag            = nnq_tag_t'({tag_valid, tag_rest});
    tag.fmt        = nnq_fmt_e'(tag_fmt);
    rcfg           = nnq_rcfg_t'(rcfg_noise);
    rcfg.qam_scale = qam_scale;
  end

  assign out_valid = out_beat.valid;

  nnq_decision #(
      .CFG       (CFG),
      .out_beat_t(out_beat_t)
  ) u_decision (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_i      (symbols_in),
      .tag_i       (tag),
      .rcfg_i      (rcfg),
      .out_o       (out_beat),
      .next_valid_o(next_valid),
      .next_bits_o (beat_next_bits)
  );

endmodule
