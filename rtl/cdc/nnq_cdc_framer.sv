// =============================================================================
// nnq_cdc_framer.sv : input register and overlap-save half-block framing
// =============================================================================

module nnq_cdc_framer
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    parameter type beat_t = struct packed {
      logic                                                              valid;
      logic [NNQ_CDC_LANES-1:0][3*CFG.FFT_SIZE/8-1:0][NNQ_CDC_SMP_W-1:0] lanes;
    },
    parameter type frame_half_t = struct packed {
      nnq_cdc_tag_t                                        tag;
      nnq_cdc_smp_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    }
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Input beat, cycle c, taken while ready_o is high
    input  beat_t beat_i,
    output logic  ready_o,

    // Half-block, cycle c + 2
    output frame_half_t half_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned H = cdc_half(CFG);
  localparam int unsigned M = cdc_overlap(CFG);
  localparam int unsigned S = cdc_samples(CFG);

  // An A beat gives its first Lead samples to half-block A and carries the
  // rest into half-block B
  localparam int unsigned Carry = S / 3;
  localparam int unsigned Lead = S - Carry;

  typedef nnq_cdc_smp_t [NNQ_CDC_POLS-1:0][S-1:0] beat_smp_t;
  typedef nnq_cdc_smp_t [NNQ_CDC_POLS-1:0][M-1:0] overlap_t;
  typedef nnq_cdc_smp_t [NNQ_CDC_POLS-1:0][Carry-1:0] carry_t;
  typedef nnq_cdc_smp_t [NNQ_CDC_POLS-1:0][H-1:0] half_smp_t;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  logic                                               ready_q;
  logic                                               beat_valid;
  logic                                               in_valid_q;
  logic [NNQ_CDC_LANES-1:0][S-1:0][NNQ_CDC_SMP_W-1:0] in_lanes_q;

  // Beats are accepted from the cycle after the reset release. The gate sits
  // here, beside the register it feeds, so the top level's port drives this
  // unit with no logic between them. The flop leaves on ready_o rather than
  // the gated valid, to keep the port off any path from an input.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign beat_valid = beat_i.valid && ready_q;
  assign ready_o    = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      in_lanes_q <= beat_i.lanes;
    end
  end

  // Complex samples of each polarization
  beat_smp_t samples;

  always_comb begin
    for (int unsigned pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      for (int unsigned i = 0; i < S; i++) begin
        samples[pol][i].re = in_lanes_q[2*pol][i];
        samples[pol][i].im = in_lanes_q[2*pol+1][i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase, overlap and carried samples
  // ---------------------------------------------------------------------------

  // phase_q is high when the next valid beat is a B beat
  logic     phase_q;
  overlap_t overlap_q;
  carry_t   carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= 1'b0;
      overlap_q <= '0;
    end else if (in_valid_q) begin
      phase_q <= !phase_q;
      if (phase_q) begin
        for (int unsigned pol = 0; pol < NNQ_CDC_POLS; pol++) begin
          overlap_q[pol] <= samples[pol][S-1:S-M];
        end
      end
    end
  end

  // Written by every A beat before its B beat reads it, so it needs no reset
  always_ff @(posedge clk) begin
    if (in_valid_q && !phase_q) begin
      for (int unsigned pol = 0; pol < NNQ_CDC_POLS; pol++) begin
        carry_q[pol] <= samples[pol][S-1:Lead];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Half-block register
  // ---------------------------------------------------------------------------

  half_smp_t    points;
  half_smp_t    points_q;
  nnq_cdc_tag_t tag_q;

  always_comb begin
    for (int unsigned pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      if (phase_q) begin
        points[pol] = {samples[pol], carry_q[pol]};
      end else begin
        points[pol] = {samples[pol][Lead-1:0], overlap_q[pol]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q.valid <= in_valid_q;
      tag_q.odd   <= phase_q;
      tag_q.stamp <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      points_q <= points;
    end
  end

  assign half_o.tag    = tag_q;
  assign half_o.points = points_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (M + Lead == H && Carry + S == H)
    else $fatal(1, "beat of %0d samples does not frame a half-block of %0d", S, H);
  end

  // Kind of the last valid half-block, B at reset so the first one is an A
  logic last_odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_odd_q <= 1'b1;
    end else if (half_o.tag.valid) begin
      last_odd_q <= half_o.tag.odd;
    end
  end

  // verilog_format: off
  a_halves_alternate : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_o.tag.valid |-> half_o.tag.odd != last_odd_q
  );

  a_one_half_per_valid_beat : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && $past(rst_n, 2)
    |-> half_o.tag.valid == $past(beat_valid, 2)
  );

  a_phase_moves_on_valid_beats : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) |-> phase_q == ($past(phase_q) ^ $past(in_valid_q))
  );

  a_stamp_zero : assert property (
    @(posedge clk) disable iff (!rst_n)
    half_o.tag.stamp == '0
  );
  // verilog_format: on
`endif

endmodule
