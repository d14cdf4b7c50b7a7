// =============================================================================
// nnq_cdc_monitor_tb.sv : flat-port wrapper of the dispersion monitor
// =============================================================================

module nnq_cdc_monitor_tb
  import nnq_cdc_pkg::*;
#(
    parameter int unsigned FFT_SIZE = 32,
    localparam int unsigned N = FFT_SIZE,
    localparam int unsigned H = N / 2,
    localparam nnq_cdc_cfg_t CFG = '{FFT_SIZE: FFT_SIZE},
    localparam int unsigned HALF_W = $bits(
        nnq_cdc_tag_t
    ) + NNQ_CDC_POLS * H * $bits(
        nnq_cdc_spec_t
    ),
    localparam int unsigned CFG_W = $bits(nnq_cdc_mon_cfg_t),
    localparam int unsigned RES_W = $bits(nnq_cdc_mon_res_t)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [HALF_W-1:0] half_i,
    input  logic [ CFG_W-1:0] cfg_i,
    input  logic              restart_i,
    output logic [ RES_W-1:0] res_o,
    output logic              done_o
);

  typedef struct packed {
    nnq_cdc_tag_t                            tag;
    nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][H-1:0] points;
  } spec_half_t;

  spec_half_t       half;
  nnq_cdc_mon_cfg_t mon_cfg;
  nnq_cdc_mon_res_t res;

  assign half    = half_i;
  assign mon_cfg = cfg_i;
  assign res_o   = res;

  nnq_cdc_monitor #(
      .CFG        (CFG),
      .spec_half_t(spec_half_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .half_i   (half),
      .cfg_i    (mon_cfg),
      .restart_i(restart_i),
      .res_o    (res),
      .done_o   (done_o)
  );

endmodule
