// =============================================================================
// nnq_cover_bind.sv : binds the cover checkers into the design
// =============================================================================

bind nnq_top nnq_top_cover #(
    .CFG(CFG)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .ready        (ready_q),
    .psel         (psel_i),
    .penable      (penable_i),
    .pwrite       (pwrite_i),
    .pready       (pready_o),
    .adc_valid    (adc_valid_i && ready_q),
    .cfg_activated(cfg_activated),
    .act          (sup_act),
    .lock         (lock),
    .load_req     (load_req),
    .sw_restart   (sup_events[nnq_pkg::NNQ_EVT_RESTART_SW]),
    .events       (events),
    .y_tag        (bf_y_tag),
    .y            (bf_y),
    .e_tag        (err_tag),
    .e            (err),
    .cr_tag       (cr_tag),
    .cr_soft      (cr_soft),
    .taps         (tap_dist),
    .window_tag   (bf_window_tag)
);

bind nnq_top nnq_apb_cover #(
    .EN_16QAM(CFG.EN_16QAM)
) u_apb_cover (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .paddr  (paddr_i),
    .psel   (psel_i),
    .penable(penable_i),
    .pwrite (pwrite_i),
    .pwdata (pwdata_i),
    .pstrb  (pstrb_i),
    .pready (pready_o),
    .pslverr(pslverr_o)
);

bind nnq_regs_tb nnq_apb_cover #(
    .EN_16QAM(EN_16QAM)
) u_apb_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .paddr  (paddr),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pready (pready),
    .pslverr(pslverr)
);

bind nnq_sup_fsm nnq_sup_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .requested    (state_q),
    .load_req     (load_req_q),
    .sw_restart   (sw_restart_q),
    .good_count   (good_q != '0),
    .recenter     (act_o.recenter),
    .lock_shown   (lock_shown_q),
    .decide       (decide),
    .lock         (lock_q),
    .recovery     (recovery),
    .good_on_grid (err_low_q && !quiet && !singular && !mixed),
    .bad_on_grid  (err_high_q || quiet || mixed_keep),
    .off_grid     (off_grid),
    .off_grid_keep(off_grid_keep)
);

bind nnq_tap_bank nnq_tap_cover u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .grad_we(grad_we_i),
    .action (restart || load_i || rebuild || recenter),
    .acc_re (acc_re),
    .acc_im (acc_im)
);

bind nnq_ingest nnq_ingest_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .adc_valid(adc_valid),
    .activated(cfg_activated_i),
    .pending  (swap_pending_q),
    .due      (swap_pending_q && swap_count_q == SwapCount),
    .swap     (swap),
    .set_sel  (set_sel_q)
);

bind nnq_ingest_lane nnq_lane_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .dc_high (dc_en_i && valid_q[4] && dc_wide > DcWideW'(DcMax)),
    .dc_low  (dc_en_i && valid_q[4] && dc_wide < DcWideW'(DcMin)),
    .agc_high(agc_en_i && valid_q[7] && !agc_sum[AgcSumW-1] && agc_sum[AgcW]),
    .agc_low (agc_en_i && valid_q[7] && agc_sum[AgcSumW-1])
);

bind nnq_timing_filter nnq_timing_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .update  (valid_s1 && en_s1),
    .over    (integ_over),
    .negative(integ_q[INTEG_W-1])
);

bind nnq_prbs_check nnq_prbs_cover u_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .poly (poly_i),
    .sync (sync_o)
);

bind nnq_prbs_check nnq_prbs_limit_cover #(
    .EN_PRBS(CFG.EN_PRBS),
    .COUNT_W(COUNT_W)
) u_limit_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear_i)
);
