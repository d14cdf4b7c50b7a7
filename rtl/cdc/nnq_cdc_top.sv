// =============================================================================
// nnq_cdc_top.sv : chromatic-dispersion compensator top level
// =============================================================================

`ifndef NNQ_CDC_BUILD
`define NNQ_CDC_BUILD NNQ_CDC_CFG_DEFAULT
`endif

module nnq_cdc_top
  import nnq_pkg::nnq_apb_req_t;
  import nnq_pkg::nnq_apb_rsp_t;
  import nnq_pkg::NNQ_APB_AW;
  import nnq_pkg::NNQ_APB_DW;
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = nnq_cdc_pkg::`NNQ_CDC_BUILD,
    localparam int unsigned N = CFG.FFT_SIZE,
    localparam int unsigned H = N / 2,
    localparam int unsigned S = 3 * N / 8
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Input lanes
    input logic                            adc_valid_i,
    input logic [S-1:0][NNQ_CDC_SMP_W-1:0] adc_xi_i,
    input logic [S-1:0][NNQ_CDC_SMP_W-1:0] adc_xq_i,
    input logic [S-1:0][NNQ_CDC_SMP_W-1:0] adc_yi_i,
    input logic [S-1:0][NNQ_CDC_SMP_W-1:0] adc_yq_i,

    // APB4 slave
    input  logic [  NNQ_APB_AW-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  NNQ_APB_DW-1:0] pwdata_i,
    input  logic [NNQ_APB_DW/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  NNQ_APB_DW-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // Output lanes
    output logic                            out_valid_o,
    output logic [S-1:0][NNQ_CDC_SMP_W-1:0] out_xi_o,
    output logic [S-1:0][NNQ_CDC_SMP_W-1:0] out_xq_o,
    output logic [S-1:0][NNQ_CDC_SMP_W-1:0] out_yi_o,
    output logic [S-1:0][NNQ_CDC_SMP_W-1:0] out_yq_o,

    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Request and response types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                                               valid;
    logic [NNQ_CDC_LANES-1:0][S-1:0][NNQ_CDC_SMP_W-1:0] lanes;
  } beat_t;

  typedef struct packed {
    nnq_cdc_tag_t                                 tag;
    nnq_cdc_smp_t [NNQ_CDC_POLS-1:0][H-1:0]       points;
  } frame_half_t;

  typedef struct packed {
    nnq_cdc_tag_t                                 tag;
    nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][H-1:0]      points;
  } spec_half_t;

  typedef struct packed {
    nnq_cdc_tag_t                                 tag;
    nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][N-1:0]      points;
  } time_block_t;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // verilator lint_off SYNCASYNCNET
  // Assertions sample the synchronized reset on the clock
  logic rst_sync_n;
  // verilator lint_on SYNCASYNCNET

  // Beats and transfers are accepted from the cycle after the reset release.
  // The framer and the register file each hold a flop of their own for it,
  // so the reset tree stays off the port paths.
  nnq_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Port packing
  // ---------------------------------------------------------------------------

  beat_t        in_beat;
  beat_t        out_beat;
  nnq_apb_req_t apb_req;
  nnq_apb_rsp_t apb_rsp;

  assign in_beat.valid                  = adc_valid_i;
  assign in_beat.lanes[NNQ_CDC_LANE_XI] = adc_xi_i;
  assign in_beat.lanes[NNQ_CDC_LANE_XQ] = adc_xq_i;
  assign in_beat.lanes[NNQ_CDC_LANE_YI] = adc_yi_i;
  assign in_beat.lanes[NNQ_CDC_LANE_YQ] = adc_yq_i;

  assign apb_req.paddr                  = paddr_i;
  assign apb_req.psel                   = psel_i;
  assign apb_req.penable                = penable_i;
  assign apb_req.pwrite                 = pwrite_i;
  assign apb_req.pwdata                 = pwdata_i;
  assign apb_req.pstrb                  = pstrb_i;
  assign apb_req.pprot                  = pprot_i;

  assign prdata_o                       = apb_rsp.prdata;
  assign pready_o                       = apb_rsp.pready;
  assign pslverr_o                      = apb_rsp.pslverr;

  assign out_valid_o                    = out_beat.valid;
  assign out_xi_o                       = out_beat.lanes[NNQ_CDC_LANE_XI];
  assign out_xq_o                       = out_beat.lanes[NNQ_CDC_LANE_XQ];
  assign out_yi_o                       = out_beat.lanes[NNQ_CDC_LANE_YI];
  assign out_yq_o                       = out_beat.lanes[NNQ_CDC_LANE_YQ];

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  nnq_cdc_commit_t                                          commit;
  logic                                                     engine_busy;
  logic                                                     engine_done;
  logic                                                     swap_pending;
  nnq_cdc_src_e                                             swap_source;
  logic            [NNQ_CDC_STAMP_W-1:0]                    swap_count;
  logic                                                     stage_write;
  logic            [$clog2(N)-1:0]                          stage_addr;
  nnq_cdc_coef_t                                            stage_data;
  logic            [NNQ_APB_DW/8-1:0]                       stage_strb;
  logic                                                     swap_request;
  logic            [$clog2(N)-1:0]                          active_addr;
  nnq_cdc_coef_t                                            active_data;
  nnq_cdc_mon_cfg_t                                         mon_cfg;
  logic                                                     mon_restart;
  nnq_cdc_mon_res_t                                         mon_res;
  logic                                                     mon_done;
  logic            [NNQ_CDC_POLS-1:0][NNQ_CDC_SATCNT_W-1:0] sat_count;
  logic            [NNQ_CDC_POLS-1:0]                       sat_clear;
  logic                                                     sat_event;
  spec_half_t                                               spectrum;

  nnq_cdc_regs #(
      .CFG      (CFG),
      .apb_req_t(nnq_apb_req_t),
      .apb_rsp_t(nnq_apb_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .apb_i          (apb_req),
      .apb_o          (apb_rsp),
      .commit_o       (commit),
      .engine_busy_i  (engine_busy),
      .engine_done_i  (engine_done),
      .swap_pending_i (swap_pending),
      .swap_source_i  (swap_source),
      .swap_count_i   (swap_count),
      .take_tag_i     (spectrum.tag),
      .stage_write_o  (stage_write),
      .stage_addr_o   (stage_addr),
      .stage_data_o   (stage_data),
      .stage_strb_o   (stage_strb),
      .swap_request_o (swap_request),
      .active_addr_o  (active_addr),
      .active_data_i  (active_data),
      .mon_cfg_o      (mon_cfg),
      .mon_restart_o  (mon_restart),
      .mon_res_i      (mon_res),
      .mon_done_i     (mon_done),
      .sat_count_i    (sat_count),
      .sat_clear_o    (sat_clear),
      .sat_event_i    (sat_event),
      .irq_o          (irq_o)
  );

  // ---------------------------------------------------------------------------
  // Framer and forward transform
  // ---------------------------------------------------------------------------

  logic        beat_ready;
  frame_half_t frame_half;

  nnq_cdc_framer #(
      .CFG         (CFG),
      .beat_t      (beat_t),
      .frame_half_t(frame_half_t)
  ) u_framer (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .beat_i (in_beat),
      .ready_o(beat_ready),
      .half_o (frame_half)
  );

  nnq_cdc_fft #(
      .CFG         (CFG),
      .frame_half_t(frame_half_t),
      .spec_half_t (spec_half_t)
  ) u_fft (
      .clk   (clk),
      .rst_n (rst_sync_n),
      .half_i(frame_half),
      .half_o(spectrum)
  );

  // ---------------------------------------------------------------------------
  // Coefficients and spectral multiply
  // ---------------------------------------------------------------------------

  nnq_cdc_coef_t [              N-1:0]     active_set;
  logic                                    engine_write;
  logic          [        $clog2(N)-1:0]   engine_addr;
  nnq_cdc_coef_t                           engine_data;
  spec_half_t                              product;

  nnq_cdc_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk     (clk),
      .rst_n   (rst_sync_n),
      .commit_i(commit),
      .busy_o  (engine_busy),
      .write_o (engine_write),
      .addr_o  (engine_addr),
      .data_o  (engine_data),
      .done_o  (engine_done)
  );

  nnq_cdc_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .take_tag_i    (spectrum.tag),
      .engine_write_i(engine_write),
      .engine_addr_i (engine_addr),
      .engine_data_i (engine_data),
      .engine_done_i (engine_done),
      .commit_i      (commit.start),
      .stage_write_i (stage_write),
      .stage_addr_i  (stage_addr),
      .stage_data_i  (stage_data),
      .stage_strb_i  (stage_strb),
      .swap_request_i(swap_request),
      .active_addr_i (active_addr),
      .active_data_o (active_data),
      .active_set_o  (active_set),
      .pending_o     (swap_pending),
      .source_o      (swap_source),
      .count_o       (swap_count)
  );

  nnq_cdc_mult #(
      .CFG        (CFG),
      .spec_half_t(spec_half_t)
  ) u_mult (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .half_i      (spectrum),
      .swap_count_i(swap_count),
      .active_set_i(active_set),
      .half_o      (product)
  );

  // ---------------------------------------------------------------------------
  // Dispersion monitor
  // ---------------------------------------------------------------------------

  nnq_cdc_monitor #(
      .CFG        (CFG),
      .spec_half_t(spec_half_t)
  ) u_monitor (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .half_i   (product),
      .cfg_i    (mon_cfg),
      .restart_i(mon_restart),
      .res_o    (mon_res),
      .done_o   (mon_done)
  );

  // ---------------------------------------------------------------------------
  // Inverse transform and output
  // ---------------------------------------------------------------------------

  time_block_t time_block;

  nnq_cdc_ifft #(
      .CFG         (CFG),
      .spec_half_t (spec_half_t),
      .time_block_t(time_block_t)
  ) u_ifft (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .half_i (product),
      .block_o(time_block)
  );

  nnq_cdc_output #(
      .CFG         (CFG),
      .time_block_t(time_block_t),
      .beat_t      (beat_t)
  ) u_output (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .block_i    (time_block),
      .beat_o     (out_beat),
      .sat_count_o(sat_count),
      .sat_clear_i(sat_clear),
      .sat_event_o(sat_event)
  );

  // ---------------------------------------------------------------------------
  // Accepted beats and taken swaps
  // ---------------------------------------------------------------------------

  // Read by the assertions and the proof harness only, so synthesis drops
  // them. A swap is taken with a valid even half at the multiply while one is
  // pending, and a half taken there carries the bank's count after that swap.
  logic                       beat_taken;
  logic                       swap_taken;
  // verilator lint_off UNUSEDSIGNAL
  logic [NNQ_CDC_STAMP_W-1:0] take_stamp;
  // verilator lint_on UNUSEDSIGNAL

  assign beat_taken = in_beat.valid && beat_ready;
  assign swap_taken = swap_pending && spectrum.tag.valid && !spectrum.tag.odd;
  assign take_stamp = swap_count + NNQ_CDC_STAMP_W'(swap_taken);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (N >= 32 && N <= 256 && (N & (N - 1)) == 0)
    else $fatal(1, "FFT_SIZE must be a power of two from 32 to 256");
    assert (cdc_lat_total(CFG) <= 40)
    else $fatal(1, "latency over 40 clocks");
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_sync_n |-> !out_valid_o);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_sync_n |-> !pready_o);

  // Every completed block leaves as two consecutive beats after the fixed latency
  a_block_latency :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      frame_half.tag.valid && frame_half.tag.odd |->
      ##(cdc_lat_total(CFG) - NNQ_CDC_LAT_FRM) out_valid_o ##1 out_valid_o);

  // Staging set owner
  a_stage_write_owner :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      stage_write |-> !engine_busy && !swap_pending);

  a_swap_request_owner :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      swap_request |-> !engine_busy && !swap_pending);

  a_pending_not_busy :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !(engine_busy && swap_pending));

  // Swaps fall outside engine runs
  a_no_swap_in_run :
  assert property (@(posedge clk) disable iff (!rst_sync_n) swap_taken |-> !engine_busy);

  // The last commit's run leaves a pending swap N + 8 cycles after it
  a_swap_pending_after_run :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      commit.start ##1 !commit.start [* N + 7] |=> swap_pending);

  // Block stream: B beats at the ports against output beat pairs. A block is
  // in flight from its B beat to its second output beat, and B beats are at
  // least two cycles apart.
  localparam int unsigned Latency = cdc_lat_total(CFG);
  localparam int unsigned MaxBlocks = Latency / 2 + 1;
  localparam int unsigned BlockW = $clog2(MaxBlocks + 2);
  localparam int unsigned SettleW = $clog2(Latency + 3);

  logic               b_phase_q;
  logic               b_beat;
  logic               out_second_q;
  logic               pair_done;
  logic [ BlockW-1:0] in_flight_q;
  logic [SettleW-1:0] settle_q;

  assign b_beat    = beat_taken && b_phase_q;
  assign pair_done = out_valid_o && out_second_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      b_phase_q    <= 1'b0;
      out_second_q <= 1'b0;
      in_flight_q  <= '0;
      settle_q     <= '0;
    end else begin
      b_phase_q    <= b_phase_q ^ beat_taken;
      out_second_q <= out_second_q ^ out_valid_o;
      in_flight_q  <= in_flight_q + BlockW'(b_beat) - BlockW'(pair_done);
      if (settle_q != SettleW'(Latency + 2)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // verilator lint_off TICKCOUNT
  // The check looks back over the whole pipeline
  a_beats_from_blocks :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      settle_q == SettleW'(Latency + 2) |->
      out_valid_o == ($past(
      b_beat, Latency
  ) || $past(
      b_beat, Latency + 1
  )));
  // verilator lint_on TICKCOUNT

  a_blocks_in_flight :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      in_flight_q <= BlockW'(MaxBlocks) && (!pair_done || in_flight_q != '0));
`endif

endmodule
