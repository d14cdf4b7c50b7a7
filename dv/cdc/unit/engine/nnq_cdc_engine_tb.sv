// =============================================================================
// nnq_cdc_engine_tb.sv : flat-port wrapper of the coefficient engine
// =============================================================================

module nnq_cdc_engine_tb
  import nnq_cdc_pkg::*;
#(
    parameter  int unsigned  FFT_SIZE = 32,
    localparam int unsigned  N        = FFT_SIZE,
    localparam nnq_cdc_cfg_t CFG      = '{FFT_SIZE: FFT_SIZE},
    localparam int unsigned  COMMIT_W = $bits(nnq_cdc_commit_t),
    localparam int unsigned  COEF_W   = $bits(nnq_cdc_coef_t)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [ COMMIT_W-1:0] commit_i,
    output logic                 busy_o,
    output logic                 write_o,
    output logic [$clog2(N)-1:0] addr_o,
    output logic [   COEF_W-1:0] data_o,
    output logic                 done_o
);

  nnq_cdc_commit_t commit;
  nnq_cdc_coef_t   data;

  assign commit = commit_i;
  assign data_o = data;

  nnq_cdc_engine #(
      .CFG(CFG)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .commit_i(commit),
      .busy_o  (busy_o),
      .write_o (write_o),
      .addr_o  (addr_o),
      .data_o  (data),
      .done_o  (done_o)
  );

endmodule
