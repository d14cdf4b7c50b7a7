// =============================================================================
// nnq_cdc_formal.sv : proof harness of the compensator control rules
// =============================================================================

module nnq_cdc_formal
  import nnq_pkg::NNQ_APB_AW;
  import nnq_pkg::NNQ_APB_DW;
  import nnq_cdc_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_REDUCED,
    localparam int unsigned  N   = CFG.FFT_SIZE
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,

    // APB ports
    input logic [  NNQ_APB_AW-1:0] paddr_i,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [  NNQ_APB_DW-1:0] pwdata_i,
    input logic [NNQ_APB_DW/8-1:0] pstrb_i,
    input logic                    pready_o,

    // Staging set and swap
    input logic                       commit_start,
    input logic                       engine_busy,
    input logic                       engine_write,
    input logic                       engine_done,
    input logic                       stage_write,
    input logic                       swap_request,
    input logic                       swap_pending,
    input logic [NNQ_CDC_STAMP_W-1:0] swap_count,
    input logic                       swap_taken,
    input logic [NNQ_CDC_STAMP_W-1:0] take_stamp,

    // Stream
    input logic         beat_taken,
    input nnq_cdc_tag_t spectrum_tag,
    input nnq_cdc_tag_t product_tag,
    input logic         out_valid_o
);

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------

  // A block is in flight from its B beat to its second output beat, and B
  // beats are at least two cycles apart
  localparam int unsigned Latency = cdc_lat_total(CFG);
  localparam int unsigned MaxBlocks = Latency / 2 + 1;
  localparam int unsigned BlockW = $clog2(MaxBlocks + 2);

  // Cycles since the last commit, held at RunIdle when none is recent
  localparam int unsigned RunDone = N + NNQ_CDC_ENG_DELAY - 1;
  localparam int unsigned RunIdle = RunDone + 2;
  localparam int unsigned AgeW = $clog2(RunIdle + 1);

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  logic                    started_q = 1'b0;
  logic                    access_due_q = 1'b0;
  logic [  NNQ_APB_AW-1:0] paddr_q;
  logic                    pwrite_q;
  logic [  NNQ_APB_DW-1:0] pwdata_q;
  logic [NNQ_APB_DW/8-1:0] pstrb_q;

  always_ff @(posedge clk) begin
    started_q    <= 1'b1;
    access_due_q <= psel_i && (!penable_i || !pready_o);
    paddr_q      <= paddr_i;
    pwrite_q     <= pwrite_i;
    pwdata_q     <= pwdata_i;
    pstrb_q      <= pstrb_i;
  end

  // Reset in the first cycle only
  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);

  // APB: an access phase follows its setup phase and holds the transfer until
  // pready. Beats are free, with any gap pattern.
  assume property (@(posedge clk) !penable_i || psel_i);
  assume property (@(posedge clk) !(psel_i && penable_i) || access_due_q);
  assume property (@(posedge clk) !access_due_q || (psel_i && penable_i));
  assume property (
    @(posedge clk) !access_due_q ||
      (paddr_i == paddr_q && pwrite_i == pwrite_q && pwdata_i == pwdata_q && pstrb_i == pstrb_q)
  );

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------

  logic                       phase_b_q;
  logic                       b_beat;
  logic [          Latency:0] b_beats_q;
  logic                       out_second_q;
  logic                       pair_done;
  logic [         BlockW-1:0] in_flight_q;
  logic                       spectrum_even_q;
  logic                       product_even_q;
  logic [NNQ_CDC_STAMP_W-1:0] product_stamp_q;
  logic [NNQ_CDC_STAMP_W-1:0] take_stamp_q;
  logic [NNQ_CDC_STAMP_W-1:0] swap_count_q;
  logic                       swap_taken_q;
  logic [           AgeW-1:0] age_q;

  // Beats alternate A and B from reset, counted on the beats the block accepts
  assign b_beat    = beat_taken && phase_b_q;
  assign pair_done = out_valid_o && out_second_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      phase_b_q       <= 1'b0;
      b_beats_q       <= '0;
      out_second_q    <= 1'b0;
      in_flight_q     <= '0;
      spectrum_even_q <= 1'b0;
      product_even_q  <= 1'b0;
      product_stamp_q <= '0;
      take_stamp_q    <= '0;
      swap_count_q    <= '0;
      swap_taken_q    <= 1'b0;
      age_q           <= AgeW'(RunIdle);
    end else begin
      phase_b_q       <= phase_b_q ^ beat_taken;
      b_beats_q       <= {b_beats_q[Latency-1:0], b_beat};
      out_second_q    <= out_second_q ^ out_valid_o;
      in_flight_q     <= in_flight_q + BlockW'(b_beat) - BlockW'(pair_done);
      spectrum_even_q <= spectrum_tag.valid && !spectrum_tag.odd;
      product_even_q  <= product_tag.valid && !product_tag.odd;
      product_stamp_q <= product_tag.stamp;
      take_stamp_q    <= take_stamp;
      swap_count_q    <= swap_count;
      swap_taken_q    <= swap_taken;
      if (commit_start) begin
        age_q <= AgeW'(1);
      end else if (age_q != AgeW'(RunIdle)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // One task per rule, so each has its own time limit and verdict
`ifdef NNQ_CDC_FORMAL_OWNER
  // Staging set: one writer, software only while neither the engine nor a
  // pending swap owns it, the engine only during its run
  f_one_writer :
  assert property (@(posedge clk) !rst_sync_n || !(engine_write && stage_write));
  f_stage_write_owner :
  assert property (@(posedge clk) !rst_sync_n || !(stage_write && (engine_busy || swap_pending)));
  f_swap_request_owner :
  assert property (@(posedge clk) !rst_sync_n || !(swap_request && (engine_busy || swap_pending)));
  f_engine_write_not_pending :
  assert property (@(posedge clk) !rst_sync_n || !(engine_write && swap_pending));
  f_engine_write_in_run :
  assert property (@(posedge clk) !rst_sync_n || !engine_write || engine_busy);
  f_pending_not_busy :
  assert property (@(posedge clk) !rst_sync_n || !(engine_busy && swap_pending));
`endif

`ifdef NNQ_CDC_FORMAL_SWAP
  // The bank's count moves only after a swap, that is with a valid even half
  // at the multiply, and then by one. A swap never falls in a run.
  f_swap_on_even_half :
  assert property (
    @(posedge clk) !rst_sync_n ||
      swap_count == swap_count_q + NNQ_CDC_STAMP_W'(swap_taken_q)
  );
  f_no_swap_in_run :
  assert property (@(posedge clk) !rst_sync_n || !(swap_taken && (engine_write || engine_busy)));

  // The odd half follows its even half at the multiply, so no swap falls
  // between them
  f_odd_follows_even :
  assert property (
    @(posedge clk) !rst_sync_n || spectrum_even_q == (spectrum_tag.valid && spectrum_tag.odd)
  );

  // Both halves are taken and leave the multiply with one stamp
  f_one_stamp_taken :
  assert property (
    @(posedge clk) !rst_sync_n || !(spectrum_tag.valid && spectrum_tag.odd) ||
      take_stamp == take_stamp_q
  );
  f_halves_leave_together :
  assert property (
    @(posedge clk) !rst_sync_n || product_even_q == (product_tag.valid && product_tag.odd)
  );
  f_one_stamp_out :
  assert property (
    @(posedge clk) !rst_sync_n || !(product_tag.valid && product_tag.odd) ||
      product_tag.stamp == product_stamp_q
  );
`endif

`ifdef NNQ_CDC_FORMAL_BLOCKS
  // Two output beats per B beat, exactly Latency and Latency + 1 cycles later
  f_beats_from_blocks :
  assert property (
    @(posedge clk) !rst_sync_n || out_valid_o == (b_beats_q[Latency-1] || b_beats_q[Latency])
  );
`endif

`ifdef NNQ_CDC_FORMAL_COUNT
  // The beat rule of the task above, taken as proved. The count then has to
  // equal the B beats of the last Latency + 1 cycles, at most one in two.
  assume property (
    @(posedge clk) !rst_sync_n || out_valid_o == (b_beats_q[Latency-1] || b_beats_q[Latency])
  );
  f_b_after_a :
  assert property (@(posedge clk) !rst_sync_n || !(b_beats_q[0] && phase_b_q));
  f_b_beats_apart :
  assert property (@(posedge clk) !rst_sync_n || (b_beats_q & (b_beats_q >> 1)) == '0);
  f_second_beat :
  assert property (@(posedge clk) !rst_sync_n || out_second_q == b_beats_q[Latency]);
  f_in_flight_count :
  assert property (@(posedge clk) !rst_sync_n || in_flight_q == BlockW'($countones(b_beats_q)));

  // Blocks in flight never go below zero or above the pipeline's capacity
  f_no_pair_without_block :
  assert property (@(posedge clk) !rst_sync_n || !pair_done || in_flight_q != '0);
  f_blocks_in_flight :
  assert property (@(posedge clk) !rst_sync_n || in_flight_q <= BlockW'(MaxBlocks));
`endif

`ifdef NNQ_CDC_FORMAL_ENGINE
  // The last commit's run ends N + 7 cycles after it, with the swap request,
  // and leaves a pending swap in the cycle after
  f_busy_in_run :
  assert property (@(posedge clk) !rst_sync_n || !engine_busy || age_q <= AgeW'(RunDone));
  f_done_in_time :
  assert property (@(posedge clk) !rst_sync_n || engine_done == (age_q == AgeW'(RunDone)));
  f_pending_after_run :
  assert property (@(posedge clk) !rst_sync_n || age_q != AgeW'(RunDone + 1) || swap_pending);
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  c_swap_after_run :
  cover property (@(posedge clk) rst_sync_n && swap_taken && age_q == AgeW'(RunDone + 1));
  c_software_swap :
  cover property (@(posedge clk) rst_sync_n && swap_taken && age_q == AgeW'(RunIdle));
  c_stage_write :
  cover property (@(posedge clk) rst_sync_n && stage_write);
  c_commit_cancels_swap :
  cover property (@(posedge clk) rst_sync_n && commit_start && swap_pending);
  c_pipeline_full :
  cover property (@(posedge clk) rst_sync_n && pair_done && in_flight_q == BlockW'(MaxBlocks));

endmodule

bind nnq_cdc_top nnq_cdc_formal #(
    .CFG(CFG)
) u_formal (
    .clk         (clk),
    .rst_n       (rst_n),
    .rst_sync_n  (rst_sync_n),
    .paddr_i     (paddr_i),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pready_o    (pready_o),
    .commit_start(commit.start),
    .engine_busy (engine_busy),
    .engine_write(engine_write),
    .engine_done (engine_done),
    .stage_write (stage_write),
    .swap_request(swap_request),
    .swap_pending(swap_pending),
    .swap_count  (swap_count),
    .swap_taken  (swap_taken),
    .take_stamp  (take_stamp),
    .beat_taken  (beat_taken),
    .spectrum_tag(spectrum.tag),
    .product_tag (product.tag),
    .out_valid_o (out_valid_o)
);
