// =============================================================================
// nnq_reset_sync.sv : reset synchronizer, asynchronous assert
// =============================================================================

module nnq_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  // verilator lint_off SYNCASYNCNET
  // Assertions elsewhere sample the synchronized reset on the clock
  logic [STAGES-1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  // Synchronizer chain
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "reset synchronizer needs at least two stages");
  end

  a_release_sync :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(rst_no) |-> $past(rst_ni, STAGES));
`endif

endmodule
