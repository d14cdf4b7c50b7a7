// =============================================================================
// nnq_cdc_bank_cover.sv : cover points of swap places and sources
// =============================================================================

module nnq_cdc_bank_cover
  import nnq_cdc_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // The stamp of the tag is not read
    input logic         clk,
    input logic         rst_n,
    input nnq_cdc_tag_t take_tag,
    input logic         pending,
    input nnq_cdc_src_e pending_source,
    input logic         swap,
    input logic         commit
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned GapWait = 4;

  typedef enum logic [1:0] {
    PLACE_EVEN,
    PLACE_ODD,
    PLACE_IDLE
  } place_e;

  // ---------------------------------------------------------------------------
  // Place of the first pending cycle and the wait for the swap
  // ---------------------------------------------------------------------------

  logic take_even;
  logic take_odd;
  logic pending_seen_q;
  logic first;
  place_e place_q;
  logic [7:0] wait_q;
  logic cancel_q;

  assign take_even = take_tag.valid && !take_tag.odd;
  assign take_odd  = take_tag.valid && take_tag.odd;
  assign first     = pending && !pending_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_seen_q <= 1'b0;
      place_q        <= PLACE_EVEN;
      wait_q         <= '0;
      cancel_q       <= 1'b0;
    end else begin
      pending_seen_q <= pending;
      if (first) begin
        place_q <= take_even ? PLACE_EVEN : take_odd ? PLACE_ODD : PLACE_IDLE;
        wait_q  <= 8'd1;
      end else if (pending && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
      cancel_q <= commit && pending && !swap;
    end
  end

  // ---------------------------------------------------------------------------
  // Swaps
  // ---------------------------------------------------------------------------

  c_swap_place_even :
  cover property (@(posedge clk) disable iff (!rst_n) swap && first);
  c_swap_place_odd :
  cover property (@(posedge clk) disable iff (!rst_n) swap && !first && place_q == PLACE_ODD);
  c_swap_place_idle :
  cover property (@(posedge clk) disable iff (!rst_n) swap && !first && place_q == PLACE_IDLE);
  c_swap_in_gap :
  cover property (@(posedge clk) disable iff (!rst_n) swap && !first && wait_q > 8'(GapWait));
  c_swap_engine :
  cover property (@(posedge clk) disable iff (!rst_n) swap && pending_source == NNQ_CDC_SRC_ENGINE);
  c_swap_software :
  cover property (@(posedge clk) disable iff (!rst_n)
      swap && pending_source == NNQ_CDC_SRC_SOFTWARE);

  // ---------------------------------------------------------------------------
  // Commits that meet a pending swap
  // ---------------------------------------------------------------------------

  c_commit_pending :
  cover property (@(posedge clk) disable iff (!rst_n) commit && pending);
  c_commit_in_swap_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) commit && swap);
  c_swap_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) commit && pending && !swap);
  c_even_after_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_q && take_even);

endmodule
