// =============================================================================
// nnq_ingest_tb.sv : flat-port wrapper of the ingest unit
// =============================================================================

module nnq_ingest_tb
  import nnq_pkg::*;
#(
    parameter int unsigned SYMS = 4,
    localparam int unsigned S = 2 * SYMS,
    localparam int unsigned G = (SYMS < NNQ_GRAD_MAX) ? SYMS : NNQ_GRAD_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic                             adc_valid_i,
    input logic                             ready_i,
    input logic [NNQ_LANES*S*NNQ_ADC_W-1:0] adc_lanes_i,

    input logic                              fmt_i,
    input logic                              dc_en_i,
    input logic                              agc_en_i,
    input logic [           NNQ_SHIFT_W-1:0] dc_shift_i,
    input logic [           NNQ_SHIFT_W-1:0] agc_shift_i,
    input logic [            NNQ_GAIN_W-1:0] agc_gain_i,
    input logic [                      15:0] agc_target_i,
    input logic [                      15:0] los_floor_i,
    input logic [                      15:0] los_count_i,
    input logic [  NNQ_LANES*NNQ_SKEW_W-1:0] skew_i,
    input logic [NNQ_GRAD_MAX*NNQ_POS_W-1:0] grad_pos_i,
    input logic                              cfg_activated_i,

    output logic [ NNQ_LANES*S*NNQ_BFI_W-1:0] samples_o,
    output logic                              tag_valid_o,
    output logic                              tag_first_o,
    output logic                              tag_fmt_o,
    output logic                              tag_phase_o,
    output logic [                       1:0] tag_slip_o,
    output logic [NNQ_GRAD_MAX*NNQ_POS_W-1:0] tag_grad_pos_o,
    output logic                              tag_hold_o,
    output logic                              tag_los_o,
    output logic                              los_o,
    output logic                              los_event_o
);

  localparam nnq_cfg_t CFG = '{
      SYMS_PER_CLK: SYMS,
      NUM_TAPS: NNQ_NUM_TAPS,
      GRAD_SYMS: G,
      SUBBLOCK: G,
      EN_16QAM: 1'b1,
      EN_PRBS: 1'b1
  };

  typedef struct packed {
    logic                                       valid;
    logic [NNQ_LANES-1:0][S-1:0][NNQ_ADC_W-1:0] lanes;
  } adc_beat_t;

  adc_beat_t adc;
  nnq_rcfg_t rcfg;
  nnq_tag_t  tag;

  assign adc.valid = adc_valid_i;
  assign adc.lanes = adc_lanes_i;

  always_comb begin
    rcfg            = '0;
    rcfg.fmt        = nnq_fmt_e'(fmt_i);
    rcfg.dc_en      = dc_en_i;
    rcfg.agc_en     = agc_en_i;
    rcfg.dc_shift   = dc_shift_i;
    rcfg.agc_shift  = agc_shift_i;
    rcfg.agc_gain   = agc_gain_i;
    rcfg.agc_target = agc_target_i;
    rcfg.los_floor  = los_floor_i;
    rcfg.los_count  = los_count_i;
    rcfg.skew       = skew_i;
    rcfg.grad_pos   = grad_pos_i;
  end

  nnq_ingest #(
      .CFG       (CFG),
      .adc_beat_t(adc_beat_t)
  ) u_ingest (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_i          (adc),
      .ready_i        (ready_i),
      .rcfg_i         (rcfg),
      .cfg_activated_i(cfg_activated_i),
      .samples_o      (samples_o),
      .tag_o          (tag),
      .los_o          (los_o),
      .los_event_o    (los_event_o)
  );

  assign tag_valid_o    = tag.valid;
  assign tag_first_o    = tag.first;
  assign tag_fmt_o      = tag.fmt;
  assign tag_phase_o    = tag.phase;
  assign tag_slip_o     = tag.slip;
  assign tag_grad_pos_o = tag.grad_pos;
  assign tag_hold_o     = tag.hold;
  assign tag_los_o      = tag.los;

endmodule
