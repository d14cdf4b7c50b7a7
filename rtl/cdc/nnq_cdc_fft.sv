// =============================================================================
// nnq_cdc_fft.sv : forward transform of both polarizations
// =============================================================================

module nnq_cdc_fft
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    parameter type frame_half_t = struct packed {
      nnq_cdc_tag_t                                        tag;
      nnq_cdc_smp_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    },
    parameter type spec_half_t = struct packed {
      nnq_cdc_tag_t                                         tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    },
    localparam int unsigned N = CFG.FFT_SIZE,
    localparam int unsigned L = $clog2(N) - 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  frame_half_t half_i,
    output spec_half_t  half_o
);

  // ---------------------------------------------------------------------------
  // Split stage
  // ---------------------------------------------------------------------------

  // Halves between the stages, spans N/4 down to 1. The stages take their
  // types from CFG, which lays them out as the block's own, because a stage
  // given a type cannot be a black box in a layout of the block.
  spec_half_t stage_half[L+1];

  nnq_cdc_split #(
      .CFG(CFG)
  ) u_split (
      .clk   (clk),
      .rst_n (rst_n),
      .half_i(half_i),
      .half_o(stage_half[0])
  );

  // ---------------------------------------------------------------------------
  // Half-size transform
  // ---------------------------------------------------------------------------

  // In-place stages leave element i at bin rev(i) of each half
  for (genvar stage = 0; stage < L; stage++) begin : g_stage
    nnq_cdc_fft_stage #(
        .CFG (CFG),
        .SPAN(N / 4 >> stage)
    ) u_stage (
        .clk   (clk),
        .rst_n (rst_n),
        .half_i(stage_half[stage]),
        .half_o(stage_half[stage+1])
    );
  end

  assign half_o = stage_half[L];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned Latency = NNQ_CDC_LAT_SPLIT + cdc_lat_fft(CFG);

  initial begin
    assert (L >= 2)
    else $fatal(1, "FFT_SIZE must be 8 or more");
  end

  // verilog_format: off
  a_even_latency : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_i.tag.valid && half_i.tag.odd |->
        ##Latency half_o.tag.valid && !half_o.tag.odd ##1 half_o.tag.valid && half_o.tag.odd
  );

  // verilator lint_off TICKCOUNT
  // The check looks back over the whole pipeline
  a_no_stray_output : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_o.tag.valid && !half_o.tag.odd |-> $past(half_i.tag.valid && half_i.tag.odd, Latency)
  );
  // verilator lint_on TICKCOUNT

  a_stamp_zero : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_o.tag.valid |-> half_o.tag.stamp == '0
  );
  // verilog_format: on
`endif

endmodule
