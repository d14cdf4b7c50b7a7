// =============================================================================
// nnq_cdc_eq_tb.sv : compensator ahead of the equalizer, both default builds
// =============================================================================

module nnq_cdc_eq_tb
  import nnq_pkg::*;
#(
    localparam int unsigned S = 96,
    localparam int unsigned P = S / 2
) (
    input logic clk,
    input logic rst_n,

    // Lanes into the compensator
    input logic                        adc_valid_i,
    input logic [S-1:0][NNQ_ADC_W-1:0] adc_xi_i,
    input logic [S-1:0][NNQ_ADC_W-1:0] adc_xq_i,
    input logic [S-1:0][NNQ_ADC_W-1:0] adc_yi_i,
    input logic [S-1:0][NNQ_ADC_W-1:0] adc_yq_i,

    // Compensator registers
    input  logic [NNQ_APB_AW-1:0] cdc_paddr_i,
    input  logic                  cdc_psel_i,
    input  logic                  cdc_penable_i,
    input  logic                  cdc_pwrite_i,
    input  logic [NNQ_APB_DW-1:0] cdc_pwdata_i,
    output logic [NNQ_APB_DW-1:0] cdc_prdata_o,
    output logic                  cdc_pready_o,
    output logic                  cdc_pslverr_o,

    // Equalizer registers
    input  logic [NNQ_APB_AW-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [NNQ_APB_DW-1:0] pwdata_i,
    output logic [NNQ_APB_DW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Equalizer output
    output logic                         out_valid_o,
    output logic [P-1:0][NNQ_SOFT_W-1:0] out_x_soft_i_o,
    output logic [P-1:0][NNQ_SOFT_W-1:0] out_x_soft_q_o,
    output logic [P-1:0][NNQ_SOFT_W-1:0] out_y_soft_i_o,
    output logic [P-1:0][NNQ_SOFT_W-1:0] out_y_soft_q_o,
    output logic [P-1:0][NNQ_BITS_W-1:0] out_x_bits_o,
    output logic [P-1:0][NNQ_BITS_W-1:0] out_y_bits_o
);

  logic                                lanes_valid;
  logic [        S-1:0][NNQ_ADC_W-1:0] lanes_xi;
  logic [        S-1:0][NNQ_ADC_W-1:0] lanes_xq;
  logic [        S-1:0][NNQ_ADC_W-1:0] lanes_yi;
  logic [        S-1:0][NNQ_ADC_W-1:0] lanes_yq;
  logic                                cdc_irq;
  logic [NNQ_TED_W-1:0]                ted;
  logic                                ted_valid;
  logic                                irq;

  nnq_cdc_top u_cdc (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid_i(adc_valid_i),
      .adc_xi_i   (adc_xi_i),
      .adc_xq_i   (adc_xq_i),
      .adc_yi_i   (adc_yi_i),
      .adc_yq_i   (adc_yq_i),
      .paddr_i    (cdc_paddr_i),
      .psel_i     (cdc_psel_i),
      .penable_i  (cdc_penable_i),
      .pwrite_i   (cdc_pwrite_i),
      .pwdata_i   (cdc_pwdata_i),
      .pstrb_i    (4'hF),
      .pprot_i    (3'b000),
      .prdata_o   (cdc_prdata_o),
      .pready_o   (cdc_pready_o),
      .pslverr_o  (cdc_pslverr_o),
      .out_valid_o(lanes_valid),
      .out_xi_o   (lanes_xi),
      .out_xq_o   (lanes_xq),
      .out_yi_o   (lanes_yi),
      .out_yq_o   (lanes_yq),
      .irq_o      (cdc_irq)
  );

  nnq_top u_eq (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_valid_i   (lanes_valid),
      .adc_xi_i      (lanes_xi),
      .adc_xq_i      (lanes_xq),
      .adc_yi_i      (lanes_yi),
      .adc_yq_i      (lanes_yq),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (4'hF),
      .pprot_i       (3'b000),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .out_valid_o   (out_valid_o),
      .out_x_soft_i_o(out_x_soft_i_o),
      .out_x_soft_q_o(out_x_soft_q_o),
      .out_y_soft_i_o(out_y_soft_i_o),
      .out_y_soft_q_o(out_y_soft_q_o),
      .out_x_bits_o  (out_x_bits_o),
      .out_y_bits_o  (out_y_bits_o),
      .ted_o         (ted),
      .ted_valid_o   (ted_valid),
      .irq_o         (irq)
  );

endmodule
