// =============================================================================
// nnq_cdc_cover_bind.sv : binds the compensator cover checkers
// =============================================================================

bind nnq_cdc_top nnq_cdc_top_cover #(
    .CFG(CFG)
) u_cover (
    .clk         (clk),
    .rst_pin_n   (rst_n),
    .rst_n       (rst_sync_n),
    .ready       (beat_ready),
    .paddr       (paddr_i),
    .psel        (psel_i),
    .penable     (penable_i),
    .pwrite      (pwrite_i),
    .pwdata      (pwdata_i),
    .pstrb       (pstrb_i),
    .pready      (pready_o),
    .pslverr     (pslverr_o),
    .in_valid    (beat_taken),
    .held_a      (u_framer.phase_q),
    .frame_tag   (frame_half.tag),
    .take_tag    (spectrum.tag),
    .block_tag   (time_block.tag),
    .out_valid   (out_valid_o),
    .engine_busy (engine_busy),
    .engine_done (engine_done),
    .swap_pending(swap_pending),
    .swap_taken  (swap_taken),
    .mon_done    (mon_done),
    .sat_event   (sat_event)
);

bind nnq_cdc_engine nnq_cdc_engine_cover u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .commit(commit_i.start),
    .busy  (busy_o),
    .write (write_o),
    .done  (done_o)
);

bind nnq_cdc_bank nnq_cdc_bank_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .take_tag      (take_tag_i),
    .pending       (pending_q),
    .pending_source(pending_source_q),
    .swap          (swap),
    .commit        (commit_i)
);

bind nnq_cdc_mult nnq_cdc_mult_cover #(
    .CFG(CFG)
) u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (prod_tag_q.valid),
    .partial({u_high.prod_q, u_low.prod_q})
);

bind nnq_cdc_monitor nnq_cdc_monitor_cover #(
    .TONE_W(ToneW)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (restart_i),
    .done         (done_o),
    .block_valid  (block_e.valid),
    .block_restart(block_e.restart),
    .block_enable (block_e.enable),
    .block_stamp  (block_e.stamp),
    .window_open  (window_open_q),
    .window_stamp (window_stamp_q),
    .tone_last    (group_odd_q),
    .tone         (tone_q),
    .accumulate   (accumulate),
    .keep         (acc_keep_q),
    .acc          (acc_q),
    .energy       (energy_q)
);

bind nnq_cdc_ifft_stage nnq_cdc_inverse_cover #(
    .CFG (CFG),
    .SPAN(SPAN)
) u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .tag   (half_i.tag),
    .points(half_i.points)
);

bind nnq_cdc_combine nnq_cdc_inverse_cover #(
    .CFG    (CFG),
    .COMBINE(1'b1)
) u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .tag   (half_i.tag),
    .points(half_i.points)
);

bind nnq_cdc_output nnq_cdc_output_cover #(
    .COUNT_W(CountW)
) u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .count  (count_q),
    .counter(counter_q),
    .clear  (sat_clear_i)
);
