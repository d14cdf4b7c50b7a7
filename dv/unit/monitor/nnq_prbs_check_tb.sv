// =============================================================================
// nnq_prbs_check_tb.sv : PRBS checker wrapper with flat test ports
// =============================================================================

module nnq_prbs_check_tb
  import nnq_pkg::*;
#(
    parameter int unsigned SYMS_PER_CLK = 48,
    parameter bit          EN_PRBS      = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Symbol n of polarization p at index p * SYMS_PER_CLK + n
    input logic                                             tag_valid,
    input logic                                             tag_fmt,
    input logic                                             bits_valid,
    input logic [NNQ_POLS*SYMS_PER_CLK-1:0][NNQ_BITS_W-1:0] bits,
    input logic [                      1:0]                 poly,
    input logic                                             invert,
    input logic [             NNQ_POLS-1:0]                 clear,

    output logic [NNQ_POLS-1:0] sync,
    output logic [        31:0] count_x,
    output logic [        31:0] count_y,
    output logic                error_event
);

  localparam int unsigned P = SYMS_PER_CLK;

  localparam nnq_cfg_t CFG = '{
      SYMS_PER_CLK: SYMS_PER_CLK,
      NUM_TAPS: NNQ_NUM_TAPS,
      GRAD_SYMS: (SYMS_PER_CLK < 8) ? SYMS_PER_CLK : 8,
      SUBBLOCK: (SYMS_PER_CLK < 8) ? SYMS_PER_CLK : 8,
      EN_16QAM: 1'b1,
      EN_PRBS: EN_PRBS
  };

  logic     [NNQ_POLS-1:0][P-1:0][NNQ_BITS_W-1:0] beat_bits;
  logic     [NNQ_POLS-1:0][ 31:0]                 count;
  nnq_tag_t                                       tag;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_pol
    for (genvar n = 0; n < P; n++) begin : g_sym
      assign beat_bits[pol][n] = bits[pol*P+n];
    end
  end

  always_comb begin
    tag       = '0;
    tag.valid = tag_valid;
    tag.fmt   = nnq_fmt_e'(tag_fmt);
  end

  nnq_prbs_check #(
      .CFG(CFG)
  ) u_prbs (
      .clk     (clk),
      .rst_n   (rst_n),
      .tag_i   (tag),
      .valid_i (bits_valid),
      .bits_i  (beat_bits),
      .poly_i  (poly),
      .invert_i(invert),
      .clear_i (clear),
      .sync_o  (sync),
      .count_o (count),
      .event_o (error_event)
  );

  assign count_x = count[0];
  assign count_y = count[1];

endmodule
