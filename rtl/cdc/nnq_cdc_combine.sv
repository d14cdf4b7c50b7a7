// =============================================================================
// nnq_cdc_combine.sv : last inverse stage, even and odd halves
// =============================================================================

module nnq_cdc_combine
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
    localparam int unsigned H = N / 2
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
  // Control
  // ---------------------------------------------------------------------------

  logic                               take_even;
  logic                               take_odd;
  logic                               term_valid_q;
  logic         [NNQ_CDC_STAMP_W-1:0] term_stamp_q;
  nnq_cdc_tag_t                       tag_q;

  assign take_even = half_i.tag.valid & ~half_i.tag.odd;
  assign take_odd  = half_i.tag.valid & half_i.tag.odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
      term_stamp_q <= '0;
      tag_q        <= '0;
    end else begin
      term_valid_q <= take_odd;
      term_stamp_q <= half_i.tag.stamp;
      tag_q.valid  <= term_valid_q;
      tag_q.odd    <= 1'b0;
      tag_q.stamp  <= term_stamp_q;
    end
  end

  assign block_o.tag = tag_q;

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------

  // Two slices of half the lanes each, so that each can be laid out and
  // proved alone
  localparam int unsigned Lanes = H / 2;

  nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][N-1:0] points;

  for (genvar slice = 0; slice < 2; slice++) begin : g_slice
    nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][Lanes-1:0] odd;
    nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][Lanes-1:0] low;
    nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][Lanes-1:0] high;

    for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
      assign odd[pol]                          = half_i.points[pol][slice*Lanes+:Lanes];
      assign points[pol][slice*Lanes+:Lanes]   = low[pol];
      assign points[pol][H+slice*Lanes+:Lanes] = high[pol];
    end

    nnq_cdc_combine_slice #(
        .CFG  (CFG),
        .FIRST(slice * Lanes),
        .LANES(Lanes)
    ) u_slice (
        .clk     (clk),
        .valid_i (half_i.tag.valid),
        .odd_i   (half_i.tag.odd),
        .points_i(odd),
        .low_o   (low),
        .high_o  (high)
    );
  end

  assign block_o.points = points;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  a_even_then_odd : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_even |=> take_odd
  );

  a_odd_after_even : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_odd |-> $past(take_even)
  );

  a_one_stamp : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_odd |-> half_i.tag.stamp == $past(half_i.tag.stamp)
  );

  a_block_latency : assert property (
    @(posedge clk) disable iff (!rst_n)
    take_even |-> ##NNQ_CDC_LAT_CMB block_o.tag.valid
  );

  a_block_single : assert property (
    @(posedge clk) disable iff (!rst_n)
    block_o.tag.valid |=> !block_o.tag.valid
  );
  // verilog_format: on
`endif

endmodule
