// =============================================================================
// nnq_top.sv : Nnewi-EQ equalizer and carrier recovery top level
// =============================================================================

`ifndef NNQ_BUILD
`define NNQ_BUILD NNQ_CFG_DEFAULT
`endif

module nnq_top
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = nnq_pkg::`NNQ_BUILD,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned S = 2 * P
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // ADC lanes
    input logic                        adc_valid_i,
    input logic [S-1:0][NNQ_ADC_W-1:0] adc_xi_i,
    input logic [S-1:0][NNQ_ADC_W-1:0] adc_xq_i,
    input logic [S-1:0][NNQ_ADC_W-1:0] adc_yi_i,
    input logic [S-1:0][NNQ_ADC_W-1:0] adc_yq_i,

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

    // Symbols to the decoder
    output logic                         out_valid_o,
    output logic [P-1:0][NNQ_SOFT_W-1:0] out_x_soft_i_o,
    output logic [P-1:0][NNQ_SOFT_W-1:0] out_x_soft_q_o,
    output logic [P-1:0][NNQ_SOFT_W-1:0] out_y_soft_i_o,
    output logic [P-1:0][NNQ_SOFT_W-1:0] out_y_soft_q_o,
    output logic [P-1:0][NNQ_BITS_W-1:0] out_x_bits_o,
    output logic [P-1:0][NNQ_BITS_W-1:0] out_y_bits_o,

    // Timing error to the synthesizer
    output logic [NNQ_TED_W-1:0] ted_o,
    output logic                 ted_valid_o,

    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Request and response types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                                       valid;
    logic [NNQ_LANES-1:0][S-1:0][NNQ_ADC_W-1:0] lanes;
  } adc_beat_t;

  typedef struct packed {
    logic                                       valid;
    nnq_soft_t [NNQ_POLS-1:0][P-1:0]            symbols;
    logic [NNQ_POLS-1:0][P-1:0][NNQ_BITS_W-1:0] bits;
  } out_beat_t;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // verilator lint_off SYNCASYNCNET
  // Assertions sample the synchronized reset on the clock
  logic rst_sync_n;
  // verilator lint_on SYNCASYNCNET
  logic ready_q;

  nnq_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // Beats are accepted from the cycle after the reset release, from a flop of
  // their own so the reset tree stays off the port paths. The ingest gates
  // the valid with it at its input registers, and the register file holds
  // its own copy of this flop for the APB ports.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Port packing
  // ---------------------------------------------------------------------------

  adc_beat_t    adc_beat;
  out_beat_t    out_beat;
  nnq_apb_req_t apb_req;
  nnq_apb_rsp_t apb_rsp;

  assign adc_beat.valid              = adc_valid_i;
  assign adc_beat.lanes[NNQ_LANE_XI] = adc_xi_i;
  assign adc_beat.lanes[NNQ_LANE_XQ] = adc_xq_i;
  assign adc_beat.lanes[NNQ_LANE_YI] = adc_yi_i;
  assign adc_beat.lanes[NNQ_LANE_YQ] = adc_yq_i;

  assign apb_req.paddr               = paddr_i;
  assign apb_req.psel                = psel_i;
  assign apb_req.penable             = penable_i;
  assign apb_req.pwrite              = pwrite_i;
  assign apb_req.pwdata              = pwdata_i;
  assign apb_req.pstrb               = pstrb_i;
  assign apb_req.pprot               = pprot_i;

  assign prdata_o                    = apb_rsp.prdata;
  assign pready_o                    = apb_rsp.pready;
  assign pslverr_o                   = apb_rsp.pslverr;

  assign out_valid_o                 = out_beat.valid;

  for (genvar n = 0; n < P; n++) begin : g_out
    assign out_x_soft_i_o[n] = out_beat.symbols[NNQ_POL_X][n].re;
    assign out_x_soft_q_o[n] = out_beat.symbols[NNQ_POL_X][n].im;
    assign out_y_soft_i_o[n] = out_beat.symbols[NNQ_POL_Y][n].re;
    assign out_y_soft_q_o[n] = out_beat.symbols[NNQ_POL_Y][n].im;
    assign out_x_bits_o[n]   = out_beat.bits[NNQ_POL_X][n];
    assign out_y_bits_o[n]   = out_beat.bits[NNQ_POL_Y][n];
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  nnq_rcfg_t                      rcfg;
  logic                           cfg_activated;
  nnq_tap_set_t                   tap_bank;
  nnq_tap_set_t                   load_set;
  logic                           load_req;
  logic                           load_cmd;
  nnq_sup_state_e                 sup_state;
  logic                           sup_good;
  nnq_sup_act_t                   sup_act;
  logic                           restart_cmd;
  logic           [         31:0] sup_err;
  logic                           lock;
  logic                           los;
  logic           [NNQ_EVT_W-1:0] events;
  logic           [NNQ_EVT_W-1:0] sup_events;

  localparam int unsigned SnrW = 16;
  localparam int unsigned TedIntegW = 32;
  localparam int unsigned PrbsCountW = 32;

  logic [ NNQ_POLS-1:0][      SnrW-1:0] snr;
  logic                                 snr_valid;
  logic [TedIntegW-1:0]                 ted_integ;
  logic [ NNQ_POLS-1:0]                 prbs_sync;
  logic [ NNQ_POLS-1:0][PrbsCountW-1:0] prbs_count;
  logic [ NNQ_POLS-1:0]                 prbs_clear;
  logic                                 prbs_event;

  nnq_regs #(
      .CFG      (CFG),
      .apb_req_t(nnq_apb_req_t),
      .apb_rsp_t(nnq_apb_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .apb_i          (apb_req),
      .apb_o          (apb_rsp),
      .adc_valid_i    (adc_valid_i),
      .rcfg_o         (rcfg),
      .cfg_activated_o(cfg_activated),
      .tap_bank_i     (tap_bank),
      .load_set_o     (load_set),
      .load_req_o     (load_req),
      .load_cmd_o     (load_cmd),
      .restart_cmd_o  (restart_cmd),
      .sup_state_i    (sup_state),
      .lock_i         (lock),
      .los_i          (los),
      .events_i       (events),
      .sup_err_i      (sup_err),
      .irq_o          (irq_o),
      .snr_i          (snr),
      .snr_valid_i    (snr_valid),
      .ted_word_i     (ted_o),
      .ted_integ_i    (ted_integ),
      .prbs_sync_i    (prbs_sync),
      .prbs_count_i   (prbs_count),
      .prbs_clear_o   (prbs_clear)
  );

  // ---------------------------------------------------------------------------
  // Ingest
  // ---------------------------------------------------------------------------

  logic     [NNQ_LANES-1:0][S-1:0][NNQ_BFI_W-1:0] bf_in;
  nnq_tag_t                                       bf_in_tag;
  logic                                           los_event;

  nnq_ingest #(
      .CFG       (CFG),
      .adc_beat_t(adc_beat_t)
  ) u_ingest (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .adc_i          (adc_beat),
      .ready_i        (ready_q),
      .rcfg_i         (rcfg),
      .cfg_activated_i(cfg_activated),
      .samples_o      (bf_in),
      .tag_o          (bf_in_tag),
      .los_o          (los),
      .los_event_o    (los_event)
  );

  // ---------------------------------------------------------------------------
  // Timing loop
  // ---------------------------------------------------------------------------

  nnq_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .samples_i  (bf_in),
      .tag_i      (bf_in_tag),
      .ted_en_i   (rcfg.ted_en),
      .kp_shift_i (rcfg.kp_shift),
      .ki_shift_i (rcfg.ki_shift),
      .ted_o      (ted_o),
      .ted_valid_o(ted_valid_o),
      .integ_o    (ted_integ)
  );

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------

  nnq_tap_dist_t                                                   tap_dist;
  nnq_y_t        [ NNQ_POLS-1:0][            P-1:0]                bf_y;
  nnq_tag_t                                                        bf_y_tag;
  logic          [NNQ_LANES-1:0][S+NNQ_HIST_BF-1:0][NNQ_BFI_W-1:0] bf_window;
  nnq_tag_t                                                        bf_window_tag;

  nnq_butterfly #(
      .CFG(CFG)
  ) u_butterfly (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .samples_i   (bf_in),
      .tag_i       (bf_in_tag),
      .taps_i      (tap_dist),
      .y_o         (bf_y),
      .tag_o       (bf_y_tag),
      .window_o    (bf_window),
      .window_tag_o(bf_window_tag)
  );

  // ---------------------------------------------------------------------------
  // Error
  // ---------------------------------------------------------------------------

  nnq_e_t   [    NNQ_POLS-1:0][CFG.GRAD_SYMS-1:0] err;
  nnq_tag_t                                       err_tag;
  logic     [NNQ_ERRPOW_W-1:0]                    err_pow;

  nnq_error #(
      .CFG(CFG)
  ) u_error (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .y_i        (bf_y),
      .tag_i      (bf_y_tag),
      .rcfg_i     (rcfg),
      .sup_state_i(sup_state),
      .sup_good_i (sup_good),
      .e_o        (err),
      .tag_o      (err_tag),
      .err_pow_o  (err_pow)
  );

  // ---------------------------------------------------------------------------
  // Tap update
  // ---------------------------------------------------------------------------

  nnq_tap_update #(
      .CFG(CFG)
  ) u_tap_update (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .window_i    (bf_window),
      .window_tag_i(bf_window_tag),
      .e_i         (err),
      .e_tag_i     (err_tag),
      .rcfg_i      (rcfg),
      .sup_state_i (sup_state),
      .act_i       (sup_act),
      .load_req_i  (load_req),
      .load_set_i  (load_set),
      .bank_o      (tap_bank),
      .dist_o      (tap_dist)
  );

  // ---------------------------------------------------------------------------
  // Carrier recovery
  // ---------------------------------------------------------------------------

  nnq_soft_t [NNQ_POLS-1:0][P-1:0] cr_soft;
  nnq_tag_t                        cr_tag;

  nnq_carrier #(
      .CFG(CFG)
  ) u_carrier (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .y_i        (bf_y),
      .tag_i      (bf_y_tag),
      .rcfg_i     (rcfg),
      .restart_i  (sup_act.restart),
      .sup_state_i(sup_state),
      .soft_o     (cr_soft),
      .tag_o      (cr_tag)
  );

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  logic                                       next_valid;
  logic [NNQ_POLS-1:0][P-1:0][NNQ_BITS_W-1:0] next_bits;

  nnq_decision #(
      .CFG       (CFG),
      .out_beat_t(out_beat_t)
  ) u_decision (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .soft_i      (cr_soft),
      .tag_i       (cr_tag),
      .rcfg_i      (rcfg),
      .out_o       (out_beat),
      .next_valid_o(next_valid),
      .next_bits_o (next_bits)
  );

  // ---------------------------------------------------------------------------
  // SNR estimate and PRBS checker
  // ---------------------------------------------------------------------------

  localparam int unsigned QamPowerW = nnq_qam_power_w(P);

  logic [NNQ_POLS-1:0][QamPowerW-1:0] qam_dec;
  logic [NNQ_POLS-1:0][QamPowerW-1:0] qam_err;
  logic                               qam_valid;

  nnq_snr_est #(
      .CFG(CFG)
  ) u_snr_est (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .soft_i     (cr_soft),
      .tag_i      (cr_tag),
      .qam_scale_i(rcfg.qam_scale),
      .snr_log2_i (rcfg.snr_log2),
      .snr_o      (snr),
      .snr_valid_o(snr_valid),
      .qam_dec_o  (qam_dec),
      .qam_err_o  (qam_err),
      .qam_valid_o(qam_valid)
  );

  // The checker takes the format from the tag at the decision input and the
  // bits from the last decision stage, into its own copy of the output register.
  nnq_prbs_check #(
      .CFG(CFG)
  ) u_prbs_check (
      .clk     (clk),
      .rst_n   (rst_sync_n),
      .tag_i   (cr_tag),
      .valid_i (next_valid),
      .bits_i  (next_bits),
      .poly_i  (rcfg.prbs_poly),
      .invert_i(rcfg.prbs_inv),
      .clear_i (prbs_clear),
      .sync_o  (prbs_sync),
      .count_o (prbs_count),
      .event_o (prbs_event)
  );

  always_comb begin
    events                   = sup_events;
    events[NNQ_EVT_PRBS_ERR] = prbs_event;
    events[NNQ_EVT_LOS]      = los_event;
  end

  // ---------------------------------------------------------------------------
  // Supervisor
  // ---------------------------------------------------------------------------

  nnq_supervisor #(
      .CFG(CFG)
  ) u_supervisor (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .rcfg_i       (rcfg),
      .y_i          (bf_y),
      .y_tag_i      (bf_y_tag),
      .e_tag_i      (err_tag),
      .err_pow_i    (err_pow),
      .tap_bank_i   (tap_bank),
      .load_cmd_i   (load_cmd),
      .restart_cmd_i(restart_cmd),
      .qam_dec_i    (qam_dec),
      .qam_err_i    (qam_err),
      .qam_valid_i  (qam_valid),
      .act_o        (sup_act),
      .sup_state_o  (sup_state),
      .sup_good_o   (sup_good),
      .lock_o       (lock),
      .events_o     (sup_events),
      .sup_err_o    (sup_err)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned LatencyCheck = NNQ_LAT_TOTAL;
  localparam int unsigned QamSumLatency = NNQ_SUP_QAM_SEEN - (NNQ_LAT_ING + NNQ_LAT_BF + NNQ_LAT_CR);

  initial begin
    assert (LatencyCheck <= 64)
    else $fatal(1, "main path latency %0d exceeds 64 clocks", LatencyCheck);
  end

  // From the second edge in reset, so a start state that saw no reset edge passes
  a_out_invalid_in_reset :
  assert property (@(posedge clk) !rst_sync_n ##1 !rst_sync_n |-> !out_valid_o);

  // verilator lint_off TICKCOUNT
  // The whole main path is checked at once, so the history is long
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_sync_n) out_valid_o |-> $past(
      adc_valid_i && ready_q, NNQ_LAT_TOTAL
  ));
  // verilator lint_on TICKCOUNT

  // verilog_format: off
  a_qam_sums_aligned : assert property (
    @(posedge clk) disable iff (!rst_sync_n)
    $past(rst_sync_n, QamSumLatency) && qam_valid |-> $past(cr_tag.valid, QamSumLatency)
  );

  a_prbs_copy : assert property (
    @(posedge clk) disable iff (!rst_sync_n)
    $past(rst_sync_n) |-> out_beat.valid == $past(next_valid) && out_beat.bits == $past(next_bits)
  );
  // verilog_format: on
`endif

endmodule
