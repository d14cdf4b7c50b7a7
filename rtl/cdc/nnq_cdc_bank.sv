// =============================================================================
// nnq_cdc_bank.sv : active and staging coefficient sets
// =============================================================================

module nnq_cdc_bank
  import nnq_pkg::NNQ_APB_DW;
  import nnq_cdc_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG    = NNQ_CDC_CFG_DEFAULT,
    localparam int unsigned  N      = CFG.FFT_SIZE,
    localparam int unsigned  ADDR_W = $clog2(N),
    localparam int unsigned  STRB_W = NNQ_APB_DW / 8
) (
    input  logic                                clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // The stamp of the tag is written later, at the multiply
    input  nnq_cdc_tag_t                        take_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                engine_write_i,
    input  logic          [         ADDR_W-1:0] engine_addr_i,
    input  nnq_cdc_coef_t                       engine_data_i,
    input  logic                                engine_done_i,
    input  logic                                commit_i,
    input  logic                                stage_write_i,
    input  logic          [         ADDR_W-1:0] stage_addr_i,
    input  nnq_cdc_coef_t                       stage_data_i,
    input  logic          [         STRB_W-1:0] stage_strb_i,
    input  logic                                swap_request_i,
    input  logic          [         ADDR_W-1:0] active_addr_i,
    output nnq_cdc_coef_t                       active_data_o,
    output nnq_cdc_coef_t [              N-1:0] active_set_o,
    output logic                                pending_o,
    output nnq_cdc_src_e                        source_o,
    output logic          [NNQ_CDC_STAMP_W-1:0] count_o
);

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------

  typedef nnq_cdc_coef_t [N-1:0] coef_set_t;
  typedef logic [NNQ_CDC_STAMP_W-1:0] stamp_t;
  typedef logic [NNQ_CDC_COEF_W-1:0] coef_word_t;

  function automatic coef_set_t reset_set();
    coef_set_t set;
    for (int k = 0; k < N; k++) begin
      set[k] = cdc_reset_coef(N, k);
    end
    return set;
  endfunction

  localparam coef_set_t ResetSet = reset_set();

  // Low byte and high nibble of each component, one strobe each
  localparam int unsigned LowW = 8;

  // ---------------------------------------------------------------------------
  // Swap and pending
  // ---------------------------------------------------------------------------

  // Every output comes from a flop, because the units on the other side are
  // laid out apart. The multiply takes the count one cycle after the take,
  // when it already holds a swap of the take cycle, and the register file
  // finds the swap from the pending flag and the tag itself.

  logic         pending_q;
  nnq_cdc_src_e pending_source_q;
  nnq_cdc_src_e source_q;
  stamp_t       count_q;
  logic         swap;

  assign swap = pending_q && take_tag_i.valid && !take_tag_i.odd;

  // A commit cancels the swap of a finished run, but not one taken this cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q        <= 1'b0;
      pending_source_q <= NNQ_CDC_SRC_RESET;
      source_q         <= NNQ_CDC_SRC_RESET;
      count_q          <= '0;
    end else begin
      if (commit_i) begin
        pending_q <= 1'b0;
      end else if (engine_done_i || swap_request_i) begin
        pending_q <= 1'b1;
      end else if (swap) begin
        pending_q <= 1'b0;
      end

      if (engine_done_i) begin
        pending_source_q <= NNQ_CDC_SRC_ENGINE;
      end else if (swap_request_i) begin
        pending_source_q <= NNQ_CDC_SRC_SOFTWARE;
      end

      if (swap) begin
        source_q <= pending_source_q;
        count_q  <= count_q + 1'b1;
      end
    end
  end

  assign pending_o = pending_q;
  assign source_o  = source_q;
  assign count_o   = count_q;

  // ---------------------------------------------------------------------------
  // Staging set
  // ---------------------------------------------------------------------------

  coef_set_t staging_q;

  function automatic coef_word_t merge_word(coef_word_t old_word, coef_word_t new_word,
                                            logic [1:0] strb);
    coef_word_t word;
    word = old_word;
    if (strb[0]) begin
      word[LowW-1:0] = new_word[LowW-1:0];
    end
    if (strb[1]) begin
      word[NNQ_CDC_COEF_W-1:LowW] = new_word[NNQ_CDC_COEF_W-1:LowW];
    end
    return word;
  endfunction

  // The register file refuses software writes while the engine runs, so the
  // engine's port wins only in a case that cannot occur
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= ResetSet;
    end else begin
      for (int k = 0; k < N; k++) begin
        if (engine_write_i && engine_addr_i == ADDR_W'(k)) begin
          staging_q[k] <= engine_data_i;
        end else if (stage_write_i && stage_addr_i == ADDR_W'(k)) begin
          staging_q[k].re <= merge_word(staging_q[k].re, stage_data_i.re, stage_strb_i[1:0]);
          staging_q[k].im <= merge_word(staging_q[k].im, stage_data_i.im, stage_strb_i[3:2]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active set
  // ---------------------------------------------------------------------------

  coef_set_t     active_q;
  nnq_cdc_coef_t active_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= ResetSet;
    end else if (swap) begin
      active_q <= staging_q;
    end
  end

  // Readback is registered from the set as it will be after this cycle's
  // swap. The register file samples it in the wait cycle of a read, when
  // the address has not moved since the cycle before, so the value is the
  // one that a direct read would give.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_data_q <= ResetSet[0];
    end else if (swap) begin
      active_data_q <= staging_q[active_addr_i];
    end else begin
      active_data_q <= active_q[active_addr_i];
    end
  end

  assign active_set_o  = active_q;
  assign active_data_o = active_data_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Every rule is written twice. The one-expression forms (f_) read the
  // registers below and suit a proof of the bank alone. The concurrent forms
  // (a_) run in every simulation. The block's proofs check the same rules
  // from their own harness.

  stamp_t    take_stamp;
  logic      started_q;
  logic      even_taken_q;
  logic      swap_q;
  stamp_t    take_stamp_q;
  stamp_t    count_prev_q;
  coef_set_t active_prev_q;

  // Stamp of a half taken in this cycle, the count after its swap
  assign take_stamp = count_q + stamp_t'(swap);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      even_taken_q  <= 1'b0;
      swap_q        <= 1'b0;
      take_stamp_q  <= '0;
      count_prev_q  <= '0;
      active_prev_q <= ResetSet;
    end else begin
      started_q     <= 1'b1;
      even_taken_q  <= take_tag_i.valid && !take_tag_i.odd;
      swap_q        <= swap;
      take_stamp_q  <= take_stamp;
      count_prev_q  <= count_q;
      active_prev_q <= active_q;
    end
  end

  // One writer of the staging set at a time
  f_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(engine_write_i && stage_write_i));

  // No write to the staging set while a swap is pending
  f_no_write_when_pending :
  assert property (
    @(posedge clk) disable iff (!rst_n) !pending_q || (!engine_write_i && !stage_write_i)
  );

  // No swap requested over a pending one, and never two requests at once
  f_no_request_when_pending :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !(engine_done_i || swap_request_i) || (!pending_q && !(engine_done_i && swap_request_i))
  );

  // A swap only in a cycle that takes a valid even half
  f_swap_on_even_half :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !swap || (take_tag_i.valid && !take_tag_i.odd && pending_q)
  );

  // The active set and the count change only at a swap, by one
  f_active_changes_on_swap :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !started_q || swap_q || (active_q == active_prev_q && count_q == count_prev_q)
  );

  f_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !swap_q || count_q == count_prev_q + 1'b1);

  // Both halves of a block carry one stamp
  f_one_stamp_per_block :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !(take_tag_i.valid && take_tag_i.odd) || (even_taken_q && take_stamp == take_stamp_q)
  );

`ifndef FORMAL
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) engine_write_i |-> !stage_write_i);

  a_no_write_when_pending :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    pending_q |-> !engine_write_i && !stage_write_i
  );

  a_no_request_when_pending :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    engine_done_i || swap_request_i |-> !pending_q && !(engine_done_i && swap_request_i)
  );

  a_swap_on_even_half :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    swap |-> take_tag_i.valid && !take_tag_i.odd && pending_q
  );

  a_active_changes_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && (active_q != $past(
      active_q
  ) || count_q != $past(
      count_q
  )) |-> $past(
      swap
  ));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> count_q == $past(count_q) + 1'b1);

  a_one_stamp_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) take_tag_i.valid && take_tag_i.odd |-> $past(
      take_tag_i.valid && !take_tag_i.odd
  ) && take_stamp == $past(
      take_stamp
  ));

  // The set is copied only between engine writes
  a_no_swap_while_writing :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !engine_write_i);

  // The registered readback is the set of this cycle at the address of the
  // cycle before
  a_readback_registered :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    started_q |-> active_data_o == active_q[$past(
      active_addr_i
  )]);

  // A pending swap waits for an even half or a commit
  a_pending_holds :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    pending_q && !swap && !commit_i |=> pending_q
  );
`endif
`endif

endmodule
