// =============================================================================
// nnq_regs_counters.sv : saturating supervisor event counters
// =============================================================================

module nnq_regs_counters
  import nnq_pkg::*;
#(
    parameter  int unsigned NUM_COUNTERS = NNQ_EVT_RESTART_SW + 1,
    localparam int unsigned COUNT_W      = NNQ_SUP_CNT_W
) (
    input  logic                                 clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input  logic                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic [NUM_COUNTERS-1:0]              events_i,
    input  logic [NUM_COUNTERS-1:0]              clear_i,
    input  logic [     COUNT_W-1:0]              clear_mask_i,
    output logic [NUM_COUNTERS-1:0][COUNT_W-1:0] count_o
);

  typedef logic [COUNT_W-1:0] count_t;

  count_t [NUM_COUNTERS-1:0] counter_q;
  count_t [NUM_COUNTERS-1:0] counter_kept;
  count_t [NUM_COUNTERS-1:0] next_full;
  count_t [NUM_COUNTERS-1:0] next_kept;

  function automatic count_t count_step(count_t count, logic event_seen);
    return (event_seen && count != '1) ? count + 1'b1 : count;
  endfunction

  // The mask clears byte by byte, and an increment lands on what is kept. Both
  // sums are formed ahead of the clear, which arrives late from the bus.
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    assign counter_kept[i] = counter_q[i] & ~clear_mask_i;
    assign next_full[i]    = count_step(counter_q[i], events_i[i]);
    assign next_kept[i]    = count_step(counter_kept[i], events_i[i]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[i] <= '0;
      end else begin
        counter_q[i] <= clear_i[i] ? next_kept[i] : next_full[i];
      end
    end
  end

  assign count_o = counter_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter_check
    a_counter_moves_on_event_or_clear : assert property (
      @(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && counter_q[i] != $past(counter_q[i])
      |-> $past(events_i[i]) || $past(clear_i[i] && clear_mask_i != '0)
    );

    a_counter_saturates : assert property (
      @(posedge clk) disable iff (!rst_n)
      counter_q[i] == '1 && !clear_i[i] |=> counter_q[i] == '1
    );
  end
  // verilog_format: on
`endif

endmodule
