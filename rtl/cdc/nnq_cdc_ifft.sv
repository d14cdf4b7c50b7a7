// =============================================================================
// nnq_cdc_ifft.sv : inverse transform and combine of both polarizations
// =============================================================================

module nnq_cdc_ifft
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    parameter type spec_half_t = struct packed {
      nnq_cdc_tag_t                                         tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    },
    parameter type time_block_t = struct packed {
      nnq_cdc_tag_t                                       tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE-1:0] points;
    },
    localparam int unsigned N = CFG.FFT_SIZE,
    localparam int unsigned L = $clog2(N) - 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  spec_half_t  half_i,
    output time_block_t block_o
);

  // ---------------------------------------------------------------------------
  // Half-size transform
  // ---------------------------------------------------------------------------

  // Halves between the stages, spans 1 up to N/4. Bit-reversed lanes come in
  // and natural order leaves. The stages take their types from CFG, as in
  // the forward transform.
  spec_half_t stage_half[L+1];

  assign stage_half[0] = half_i;

  for (genvar stage = 0; stage < L; stage++) begin : g_stage
    nnq_cdc_ifft_stage #(
        .CFG (CFG),
        .SPAN(1 << stage)
    ) u_stage (
        .clk   (clk),
        .rst_n (rst_n),
        .half_i(stage_half[stage]),
        .half_o(stage_half[stage+1])
    );
  end

  // ---------------------------------------------------------------------------
  // Combine
  // ---------------------------------------------------------------------------

  nnq_cdc_combine #(
      .CFG(CFG)
  ) u_combine (
      .clk    (clk),
      .rst_n  (rst_n),
      .half_i (stage_half[L]),
      .block_o(block_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned Latency = cdc_lat_fft(CFG) + NNQ_CDC_LAT_CMB;

  initial begin
    assert (L >= 2)
    else $fatal(1, "FFT_SIZE must be 8 or more");
  end

  // verilog_format: off
  // verilator lint_off TICKCOUNT
  // The checks look back over the whole pipeline
  a_block_latency : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_i.tag.valid && !half_i.tag.odd |->
        ##Latency block_o.tag.valid && block_o.tag.stamp == $past(half_i.tag.stamp, Latency)
  );

  a_no_stray_block : assert property (
    @(posedge clk) disable iff (!rst_n)
    block_o.tag.valid |-> $past(half_i.tag.valid && !half_i.tag.odd, Latency)
  );
  // verilator lint_on TICKCOUNT
  // verilog_format: on
`endif

endmodule
