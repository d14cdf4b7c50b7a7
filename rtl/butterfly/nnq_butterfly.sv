// =============================================================================
// nnq_butterfly.sv : 2x2 complex butterfly FIR with decimation by two
// =============================================================================

module nnq_butterfly
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned P   = CFG.SYMS_PER_CLK,
    localparam int unsigned S   = 2 * P,
    localparam int unsigned WIN = S + NNQ_HIST_BF
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic          [NNQ_LANES-1:0][  S-1:0][NNQ_BFI_W-1:0] samples_i,
    input  nnq_tag_t                                              tag_i,
    input  nnq_tap_dist_t                                         taps_i,
    output nnq_y_t        [ NNQ_POLS-1:0][  P-1:0]                y_o,
    output nnq_tag_t                                              tag_o,
    output logic          [NNQ_LANES-1:0][WIN-1:0][NNQ_BFI_W-1:0] window_o,
    output nnq_tag_t                                              window_tag_o
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------

  localparam int unsigned HIST = NNQ_HIST_BF;
  localparam int unsigned TAG_STAGES = NNQ_LAT_BF - 1;

  // One symbol per slice keeps a slice of the P = 4 build small enough to be
  // laid out alone.
  localparam int unsigned SLICE_SYMS = 1;
  localparam int unsigned SLICES = P / SLICE_SYMS;
  localparam int unsigned SLICE_SPAN = 2 * SLICE_SYMS + HIST - 1;

  // ---------------------------------------------------------------------------
  // Sample history
  // ---------------------------------------------------------------------------

  // Element 0 is the oldest sample. At P = 4 the history reaches two beats back.
  logic [NNQ_LANES-1:0][HIST-1:0][NNQ_BFI_W-1:0] hist_q;
  logic [NNQ_LANES-1:0][ WIN-1:0][NNQ_BFI_W-1:0] window;

  for (genvar lane = 0; lane < NNQ_LANES; lane++) begin : g_lane
    assign window[lane] = {samples_i[lane], hist_q[lane]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
    end else if (tag_i.valid) begin
      for (int lane = 0; lane < NNQ_LANES; lane++) begin
        hist_q[lane] <= window[lane][WIN-1:S];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window register
  // ---------------------------------------------------------------------------

  logic     [NNQ_LANES-1:0][WIN-1:0][NNQ_BFI_W-1:0] window_q;
  nnq_tag_t                                         window_tag_q;

  always_ff @(posedge clk) begin
    window_q <= window;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_tag_q <= '0;
    end else begin
      window_tag_q <= tag_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag stamp
  // ---------------------------------------------------------------------------

  // taps_i in this cycle belongs to the beat in window_q, so the sample phase
  // and the slip enter the tag here. A slip that arrives with an invalid beat
  // waits for the next valid one, and a later slip replaces it.
  nnq_slip_e slip_pending_q;
  nnq_slip_e slip_now;
  nnq_tag_t  stamped_tag;

  assign slip_now = (taps_i.slip != NNQ_SLIP_NONE) ? taps_i.slip : slip_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_pending_q <= NNQ_SLIP_NONE;
    end else if (window_tag_q.valid) begin
      slip_pending_q <= NNQ_SLIP_NONE;
    end else begin
      slip_pending_q <= slip_now;
    end
  end

  always_comb begin
    stamped_tag       = window_tag_q;
    stamped_tag.phase = taps_i.set.phase;
    stamped_tag.slip  = window_tag_q.valid ? slip_now : NNQ_SLIP_NONE;
  end

  assign window_o = window_q;

  // ---------------------------------------------------------------------------
  // Phase alignment
  // ---------------------------------------------------------------------------

  // Output n reads sample 2n + d - k, so shifting the window by d once here
  // keeps the phase select and its large fanout out of the multiplier stage.
  // The taps are registered in the same clock so that both reach the
  // multipliers together.
  logic          [NNQ_LANES-1:0][WIN-2:0][NNQ_BFI_W-1:0] aligned_q;
  nnq_tap_bank_t                                         taps_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NNQ_LANES; lane++) begin
      for (int w = 0; w < WIN - 1; w++) begin
        aligned_q[lane][w] <= taps_i.set.phase ? window_q[lane][w+1] : window_q[lane][w];
      end
    end
    taps_q <= taps_i.set.taps;
  end

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------

  nnq_y_t [NNQ_POLS-1:0][P-1:0] y_sum;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_pol
    for (genvar g = 0; g < SLICES; g++) begin : g_slice

      logic [NNQ_LANES-1:0][SLICE_SPAN-1:0][NNQ_BFI_W-1:0] slice_window;

      for (genvar lane = 0; lane < NNQ_LANES; lane++) begin : g_lane
        assign slice_window[lane] = aligned_q[lane][2*g*SLICE_SYMS+:SLICE_SPAN];
      end

      // Filters 2 pol and 2 pol + 1 take inputs X and Y to output pol
      nnq_bf_slice #(
          .SYMS(SLICE_SYMS)
      ) u_slice (
          .clk     (clk),
          .window_i(slice_window),
          .taps_i  (taps_q[2*pol+:NNQ_POLS]),
          .y_o     (y_sum[pol][g*SLICE_SYMS+:SLICE_SYMS])
      );

    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  // The last stage of the sum trees is registered here rather than in the
  // slices, so that a slice port drives a single flop and the wires to the
  // error, carrier and supervisor units start at this register.
  nnq_y_t [NNQ_POLS-1:0][P-1:0] y_q;

  always_ff @(posedge clk) begin
    y_q <= y_sum;
  end

  assign y_o = y_q;

  // ---------------------------------------------------------------------------
  // Tag pipeline
  // ---------------------------------------------------------------------------

  nnq_tag_t [TAG_STAGES-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[TAG_STAGES-2:0], stamped_tag};
    end
  end

  // The window tag leaves from the first tag register, one clock after its
  // window. The phase and the slip come from the tap bank's registers, so
  // they would otherwise pass through this unit back to the tap update with
  // logic on the way.
  assign window_tag_o = tag_q[0];
  assign tag_o        = tag_q[TAG_STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned HIST_BEATS = (HIST + S - 1) / S;

  initial begin
    assert (HIST_BEATS * S >= HIST && HIST == CFG.NUM_TAPS - 1)
    else $fatal(1, "history of %0d samples does not cover %0d taps", HIST, CFG.NUM_TAPS);
    assert (CFG.NUM_TAPS == NNQ_NUM_TAPS)
    else $fatal(1, "butterfly is built for %0d taps", NNQ_NUM_TAPS);
    assert (P % SLICE_SYMS == 0)
    else $fatal(1, "%0d symbols do not split into slices of %0d", P, SLICE_SYMS);
  end

  // Counts clocks since reset, so that $past never reaches into it. A start
  // state that saw no reset edge holds a random count until the first clock
  // in reset, so the reset itself also switches the checks off.
  logic [3:0] settled_q;
  logic       checks_off;
  logic       settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != 4'(NNQ_LAT_BF)) begin
      settled_q <= settled_q + 4'd1;
    end
  end

  assign checks_off = !rst_n || settled_q == '0;
  assign settled    = rst_n && settled_q == 4'(NNQ_LAT_BF);

  // Tags compared without the phase and the slip, which the butterfly writes
  nnq_tag_t tag_in_plain;
  nnq_tag_t tag_out_plain;

  always_comb begin
    tag_in_plain        = tag_i;
    tag_in_plain.phase  = 1'b0;
    tag_in_plain.slip   = NNQ_SLIP_NONE;
    tag_out_plain       = tag_o;
    tag_out_plain.phase = 1'b0;
    tag_out_plain.slip  = NNQ_SLIP_NONE;
  end

  a_hist_held_in_gap :
  assert property (@(posedge clk) disable iff (checks_off) !tag_i.valid |=> $stable(hist_q));

  a_tag_latency :
  assert property (@(posedge clk) settled |-> tag_out_plain == $past(tag_in_plain, NNQ_LAT_BF));

  // A beat takes its phase and its taps from taps_i in the same clock, and the
  // phase then travels with the beat, so neither can change inside a beat.
  a_phase_stamp :
  assert property (@(posedge clk) disable iff (checks_off) stamped_tag.phase == taps_i.set.phase);

  a_slip_on_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      stamped_tag.slip != NNQ_SLIP_NONE |-> stamped_tag.valid);

  a_slip_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      taps_i.slip != NNQ_SLIP_NONE && !window_tag_q.valid |=> slip_pending_q == $past(
      taps_i.slip
  ));

  // The samples at the multipliers were aligned by the phase in their tag
  logic [          1:0][NNQ_BFI_W-1:0] first_pair_q;
  logic [NNQ_BFI_W-1:0]                first_aligned;

  always_ff @(posedge clk) begin
    first_pair_q <= window_q[NNQ_LANE_XI][1:0];
  end

  assign first_aligned = first_pair_q[tag_q[0].phase];

  a_aligned_phase :
  assert property (@(posedge clk) disable iff (checks_off)
      aligned_q[NNQ_LANE_XI][0] == first_aligned);

  a_phase_carried :
  assert property (@(posedge clk) settled |-> tag_o.phase == $past(taps_i.set.phase, TAG_STAGES));
`endif

endmodule
