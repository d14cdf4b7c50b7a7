// =============================================================================
// nnq_cdc_top_cover.sv : compensator cover points at the top level
// =============================================================================

module nnq_cdc_top_cover
  import nnq_cdc_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    localparam int unsigned  N   = CFG.FFT_SIZE
) (
    // verilator lint_off UNUSEDSIGNAL
    // Only the valid and odd bits of the tags are read
    input logic clk,
    input logic rst_pin_n,
    input logic rst_n,
    input logic ready,

    // APB port
    input logic [NNQ_CDC_APB_AW-1:0] paddr,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [              31:0] pwdata,
    input logic [               3:0] pstrb,
    input logic                      pready,
    input logic                      pslverr,

    // Beats and blocks
    input logic         in_valid,
    input logic         held_a,
    input nnq_cdc_tag_t frame_tag,
    input nnq_cdc_tag_t take_tag,
    input nnq_cdc_tag_t block_tag,
    input logic         out_valid,

    // Engine, bank and events
    input logic engine_busy,
    input logic engine_done,
    input logic swap_pending,
    input logic swap_taken,
    input logic mon_done,
    input logic sat_event
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned L = $clog2(N) - 1;
  localparam int unsigned MultiplyLag = cdc_lat_mul_point(CFG);
  localparam int unsigned LongGap = 2 * L + 3;
  localparam int unsigned IdleW = 8;

  localparam logic [1:0] CmdSwap = 2'b10;
  localparam logic [1:0] CmdBoth = 2'b11;

  // ---------------------------------------------------------------------------
  // Input beats and blocks in flight
  // ---------------------------------------------------------------------------

  // parity_q is high when the next valid beat is a B beat. idle_q counts the
  // cycles since the last valid beat and saturates.
  logic             parity_q;
  logic             last_valid_q;
  logic [IdleW-1:0] idle_q;
  logic             seen_beat_q;
  logic [      7:0] blocks_q;
  logic             pipe_empty;
  logic             in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q     <= 1'b0;
      last_valid_q <= 1'b0;
      idle_q       <= '1;
      seen_beat_q  <= 1'b0;
      blocks_q     <= '0;
    end else begin
      last_valid_q <= in_valid;
      if (in_valid) begin
        parity_q    <= !parity_q;
        idle_q      <= IdleW'(1);
        seen_beat_q <= 1'b1;
      end else if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
      blocks_q <= blocks_q + 8'(frame_tag.valid && frame_tag.odd) - 8'(block_tag.valid);
    end
  end

  // No block waits for the multiply once the last beat's multiply cycle has passed
  assign pipe_empty = !parity_q && idle_q > IdleW'(MultiplyLag);
  assign in_flight  = blocks_q != '0 || out_valid;

  c_build_default :
  cover property (@(posedge clk) disable iff (!rst_n) take_tag.valid && !take_tag.odd && N == 256);
  c_build_reduced :
  cover property (@(posedge clk) disable iff (!rst_n) take_tag.valid && !take_tag.odd && N == 32);

  c_gap_between_halves :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && parity_q && !last_valid_q);
  c_long_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_valid && seen_beat_q && idle_q > IdleW'(LongGap));

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------

  // Sampled without reset, so the edge that sees the reset pin low still
  // holds the state of the cycle before it
  logic rst_seen_q;
  logic busy_seen_q;
  logic pending_seen_q;
  logic held_seen_q;
  logic flight_seen_q;
  logic reset_edge;

  always_ff @(posedge clk) begin
    rst_seen_q     <= rst_pin_n;
    busy_seen_q    <= engine_busy;
    pending_seen_q <= swap_pending;
    held_seen_q    <= held_a;
    flight_seen_q  <= in_flight;
  end

  assign reset_edge = rst_seen_q && !rst_pin_n;

  c_reset_busy :
  cover property (@(posedge clk) reset_edge && busy_seen_q);
  c_reset_pending :
  cover property (@(posedge clk) reset_edge && pending_seen_q);
  c_reset_held_a :
  cover property (@(posedge clk) reset_edge && held_seen_q);
  c_reset_blocks_in_flight :
  cover property (@(posedge clk) reset_edge && flight_seen_q);

  // ---------------------------------------------------------------------------
  // First cycle out of reset
  // ---------------------------------------------------------------------------

  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready;
    end
  end

  c_write_first_cycle :
  cover property (@(posedge clk) ready && !ready_q && psel && penable && pwrite && pready);
  c_read_first_cycle :
  cover property (@(posedge clk) ready && !ready_q && psel && penable && !pwrite);

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------

  logic complete;
  logic read_taken;
  logic mapped;
  logic stage_write;
  logic swap_write;
  logic why_busy;
  logic why_pending;
  logic monitor_write;
  logic [NNQ_CDC_IRQ_W-1:0] events;

  assign complete   = psel && penable && pready;
  assign read_taken = ready && psel && penable && !pwrite && !pready;

  always_comb begin
    unique case (paddr)
      NNQ_CDC_REG_ID, NNQ_CDC_REG_BUILD, NNQ_CDC_REG_CMD, NNQ_CDC_REG_STATUS, NNQ_CDC_REG_BETA,
          NNQ_CDC_REG_GAIN, NNQ_CDC_REG_STG_ADDR, NNQ_CDC_REG_STG_DATA, NNQ_CDC_REG_ACT_ADDR,
          NNQ_CDC_REG_ACT_DATA, NNQ_CDC_REG_MON_CTRL, NNQ_CDC_REG_MON_STATUS,
          NNQ_CDC_REG_MON_X_LO, NNQ_CDC_REG_MON_X_HI, NNQ_CDC_REG_MON_Y_LO, NNQ_CDC_REG_MON_Y_HI,
          NNQ_CDC_REG_SAT_X, NNQ_CDC_REG_SAT_Y, NNQ_CDC_REG_IRQ_STATUS, NNQ_CDC_REG_IRQ_ENABLE:
      mapped = 1'b1;
      default:
      mapped = paddr[1:0] == 2'b00 && paddr >= NNQ_CDC_REG_MON_SEL
          && paddr < NNQ_CDC_REG_MON_SEL + NNQ_CDC_APB_AW'(4 * NNQ_CDC_MON_SELS);
    endcase
  end

  assign stage_write = complete && pwrite && paddr == NNQ_CDC_REG_STG_DATA;
  assign swap_write  = complete && pwrite && paddr == NNQ_CDC_REG_CMD && pstrb[0]
      && pwdata[1:0] == CmdSwap;
  assign why_busy = pslverr && engine_busy;
  assign why_pending = pslverr && swap_pending && !engine_busy;

  assign events = {sat_event, mon_done, swap_taken, engine_done};
  assign monitor_write = complete && pwrite && !pslverr && (paddr == NNQ_CDC_REG_MON_CTRL
      || (mapped && paddr >= NNQ_CDC_REG_MON_SEL));

  // Refusals of the staging set, by cause
  c_refused_stage_busy :
  cover property (@(posedge clk) disable iff (!rst_n) stage_write && why_busy);
  c_refused_stage_pending :
  cover property (@(posedge clk) disable iff (!rst_n) stage_write && why_pending);
  c_refused_swap_busy :
  cover property (@(posedge clk) disable iff (!rst_n) swap_write && why_busy);
  c_refused_swap_pending :
  cover property (@(posedge clk) disable iff (!rst_n) swap_write && why_pending);
  c_refused_stage_pending_gap :
  cover property (@(posedge clk) disable iff (!rst_n) stage_write && why_pending && pipe_empty);
  c_refused_swap_pending_gap :
  cover property (@(posedge clk) disable iff (!rst_n) swap_write && why_pending && pipe_empty);

  // Errors of the map and of CMD
  c_refused_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete && pslverr && paddr[1:0] == 2'b00 && !mapped);
  c_refused_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) complete && pslverr && paddr[1:0] != 2'b00);
  c_refused_cmd_both :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete && pwrite && paddr == NNQ_CDC_REG_CMD && pstrb[0] && pwdata[1:0] == CmdBoth
      && pslverr);
  c_cmd_no_byte0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete && pwrite && paddr == NNQ_CDC_REG_CMD && !pstrb[0] && pwdata[1:0] != '0
      && !pslverr);

  c_mon_restart_without_strobes :
  cover property (@(posedge clk) disable iff (!rst_n) monitor_write && pstrb == '0);

  // Reads and clears that meet the block's own updates
  c_act_read_at_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_taken && paddr == NNQ_CDC_REG_ACT_DATA && swap_taken);
  c_pending_in_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_taken && paddr == NNQ_CDC_REG_STATUS && swap_pending && !engine_busy && pipe_empty);
  c_irq_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete && pwrite && paddr == NNQ_CDC_REG_IRQ_STATUS && pstrb[0] && !pslverr
      && (pwdata[NNQ_CDC_IRQ_W-1:0] & events) != '0);

endmodule
