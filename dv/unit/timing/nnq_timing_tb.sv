// =============================================================================
// nnq_timing_tb.sv : timing loop wrapper with flat test ports
// =============================================================================

module nnq_timing_tb
  import nnq_pkg::*;
#(
    parameter int unsigned SYMS_PER_CLK = 48
) (
    input logic clk,
    input logic rst_n,

    // Sample i of lane l at index l * 2 * SYMS_PER_CLK + i
    input logic [NNQ_LANES*2*SYMS_PER_CLK-1:0][NNQ_BFI_W-1:0] samples,
    input logic                                               tag_valid,
    input logic [        $bits(nnq_tag_t)-2:0]                tag_rest,
    input logic                                               ted_en,
    input logic [                         4:0]                kp_shift,
    input logic [                         4:0]                ki_shift,

    output logic [NNQ_TED_W-1:0] ted,
    output logic                 ted_valid,
    output logic [         31:0] integ
);

  localparam int unsigned P = SYMS_PER_CLK;
  localparam int unsigned S = 2 * P;

  localparam nnq_cfg_t CFG = '{
      SYMS_PER_CLK: SYMS_PER_CLK,
      NUM_TAPS: NNQ_NUM_TAPS,
      GRAD_SYMS: (SYMS_PER_CLK < 8) ? SYMS_PER_CLK : 8,
      SUBBLOCK: (SYMS_PER_CLK < 8) ? SYMS_PER_CLK : 8,
      EN_16QAM: 1'b1,
      EN_PRBS: 1'b1
  };

  logic [NNQ_LANES-1:0][S-1:0][NNQ_BFI_W-1:0] lanes;

  for (genvar lane = 0; lane < NNQ_LANES; lane++) begin : g_lane
    for (genvar i = 0; i < S; i++) begin : g_sample
      assign lanes[lane][i] = samples[lane*S+i];
    end
  end

  nnq_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk        (clk),
      .rst_n      (rst_n),
      .samples_i  (lanes),
      .tag_i      (nnq_tag_t'({tag_valid, tag_rest})),
      .ted_en_i   (ted_en),
      .kp_shift_i (kp_shift),
      .ki_shift_i (ki_shift),
      .ted_o      (ted),
      .ted_valid_o(ted_valid),
      .integ_o    (integ)
  );

endmodule
