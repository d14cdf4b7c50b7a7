// =============================================================================
// nnq_regs.sv : APB4 register file with shadowed configuration
// =============================================================================

module nnq_regs
  import nnq_pkg::*;
  import nnq_regs_pkg::*;
#(
    parameter  nnq_cfg_t    CFG          = NNQ_CFG_DEFAULT,
    parameter  type         apb_req_t    = nnq_apb_req_t,
    parameter  type         apb_rsp_t    = nnq_apb_rsp_t,
    localparam int unsigned SNR_W        = 16,
    localparam int unsigned INTEG_W      = 32,
    localparam int unsigned PRBS_COUNT_W = 32
) (
    input  logic                                             clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input  logic                                             rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // PPROT is ignored
    input  apb_req_t                                         apb_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t                                         apb_o,
    input  logic                                             adc_valid_i,
    output nnq_rcfg_t                                        rcfg_o,
    output logic                                             cfg_activated_o,
    input  nnq_tap_set_t                                     tap_bank_i,
    output nnq_tap_set_t                                     load_set_o,
    output logic                                             load_req_o,
    output logic                                             load_cmd_o,
    output logic                                             restart_cmd_o,
    input  nnq_sup_state_e                                   sup_state_i,
    input  logic                                             lock_i,
    input  logic                                             los_i,
    input  logic           [NNQ_EVT_W-1:0]                   events_i,
    input  logic           [         31:0]                   sup_err_i,
    output logic                                             irq_o,
    input  logic           [ NNQ_POLS-1:0][       SNR_W-1:0] snr_i,
    input  logic                                             snr_valid_i,
    input  logic           [NNQ_TED_W-1:0]                   ted_word_i,
    input  logic           [  INTEG_W-1:0]                   ted_integ_i,
    input  logic           [ NNQ_POLS-1:0]                   prbs_sync_i,
    input  logic           [ NNQ_POLS-1:0][PRBS_COUNT_W-1:0] prbs_count_i,
    output logic           [ NNQ_POLS-1:0]                   prbs_clear_o
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam int unsigned P = CFG.SYMS_PER_CLK;
  localparam int unsigned G = CFG.GRAD_SYMS;

  // GRAD_POS reset spreads the gradient symbols evenly over the beat
  function automatic word_t grad_pos_reset(int unsigned word);
    word_t value;
    value = '0;
    for (int unsigned slot = 0; slot < PosPerWord; slot++) begin
      if (word * PosPerWord + slot < G) begin
        value[8*slot+:NNQ_POS_W] = NNQ_POS_W'((word * PosPerWord + slot) * (P / G));
      end
    end
    return value;
  endfunction

  localparam word_t GradPos0Reset = grad_pos_reset(0);
  localparam word_t GradPos1Reset = grad_pos_reset(1);

  // FREQ_SHIFT reset keeps the frequency average near 12,288 symbols
  localparam word_t CrReset = (word_t'(57) << 8) | word_t'(nnq_freq_shift_reset(P));

  // A build without the checker keeps its registers mapped but empty
  localparam word_t PrbsCtrlFields = CFG.EN_PRBS ? 32'h0000_0013 : '0;
  localparam word_t PrbsStatusFields = CFG.EN_PRBS ? 32'h0000_0003 : '0;
  localparam word_t PrbsErrFields = CFG.EN_PRBS ? 32'hFFFF_FFFF : '0;

  // verilog_format: off
  localparam reg_desc_t RegMap[NumRegs] = '{
    //                  offset   access   fields         reset
    REG_ID:           '{12'h000, ACC_RO,  32'hFFFF_FFFF, 32'h0000_0000},
    REG_BUILD:        '{12'h004, ACC_RO,  32'h00F3_FFFF, 32'h0000_0000},
    REG_CMD:          '{12'h008, ACC_WO,  32'h0000_000F, 32'h0000_0000},
    REG_STATUS:       '{12'h00C, ACC_RO,  32'h0000_0077, 32'h0000_0000},
    REG_IRQ_STATUS:   '{12'h010, ACC_W1C, 32'h0000_01FF, 32'h0000_0000},
    REG_IRQ_ENABLE:   '{12'h014, ACC_RW,  32'h0000_01FF, 32'h0000_0000},
    REG_IRQ_RAW:      '{12'h018, ACC_RO,  32'h0000_01FF, 32'h0000_0000},
    REG_CTRL:         '{12'h040, ACC_RW,  32'h0000_007F, 32'h0000_0070},
    REG_INGEST:       '{12'h044, ACC_RW,  32'h0FFF_1F1F, 32'h0100_090C},
    REG_AGC_TARGET:   '{12'h048, ACC_RW,  32'h0000_FFFF, 32'h0000_0400},
    REG_LOS_CTRL:     '{12'h04C, ACC_RW,  32'hFFFF_FFFF, 32'h0010_0001},
    REG_SKEW_XI:      '{12'h050, ACC_RW,  32'h0000_1FFF, 32'h0000_0000},
    REG_SKEW_XQ:      '{12'h054, ACC_RW,  32'h0000_1FFF, 32'h0000_0000},
    REG_SKEW_YI:      '{12'h058, ACC_RW,  32'h0000_1FFF, 32'h0000_0000},
    REG_SKEW_YQ:      '{12'h05C, ACC_RW,  32'h0000_1FFF, 32'h0000_0000},
    REG_STEP:         '{12'h060, ACC_RW,  32'h001F_1F1F, 32'h0010_0B06},
    REG_R2_QPSK:      '{12'h064, ACC_RW,  32'h000F_FFFF, 32'h0000_2000},
    REG_R2_16QAM:     '{12'h068, ACC_RW,  32'h000F_FFFF, 32'h0000_2A3D},
    REG_RDE_R1:       '{12'h06C, ACC_RW,  32'h000F_FFFF, 32'h0000_0666},
    REG_RDE_R2:       '{12'h070, ACC_RW,  32'h000F_FFFF, 32'h0000_2000},
    REG_RDE_R3:       '{12'h074, ACC_RW,  32'h000F_FFFF, 32'h0000_399A},
    REG_RDE_TH12:     '{12'h078, ACC_RW,  32'h000F_FFFF, 32'h0000_1333},
    REG_RDE_TH23:     '{12'h07C, ACC_RW,  32'h000F_FFFF, 32'h0000_2CCD},
    REG_GRAD_POS0:    '{12'h080, ACC_RW,  32'h3F3F_3F3F, GradPos0Reset},
    REG_GRAD_POS1:    '{12'h084, ACC_RW,  32'h3F3F_3F3F, GradPos1Reset},
    REG_CR:           '{12'h088, ACC_RW,  32'h0000_FF0F, CrReset},
    REG_SUP_CTRL:     '{12'h0A0, ACC_RW,  32'hFFFF_0F1F, 32'h0040_0317},
    REG_LOCK_TH:      '{12'h0A4, ACC_RW,  32'hFFFF_FFFF, 32'h0012_4F80},
    REG_UNLOCK_TH:    '{12'h0A8, ACC_RW,  32'hFFFF_FFFF, 32'h001E_8480},
    REG_SUP_TH:       '{12'h0AC, ACC_RW,  32'h00FF_FFFF, 32'h000C_1080},
    REG_NORM_MAX:     '{12'h0B0, ACC_RW,  32'h0FFF_FFFF, 32'h0008_0000},
    REG_NORM_MIN:     '{12'h0B4, ACC_RW,  32'h0FFF_FFFF, 32'h0000_8000},
    REG_PWR_MIN:      '{12'h0B8, ACC_RW,  32'hFFFF_FFFF, 32'h0000_4000},
    REG_DISP_LIM:     '{12'h0BC, ACC_RW,  32'hFFFF_FFFF, 32'h645E_544D},
    REG_CNT_LOCK:     '{12'h0C0, ACC_RC,  32'h0000_FFFF, 32'h0000_0000},
    REG_CNT_UNLOCK:   '{12'h0C4, ACC_RC,  32'h0000_FFFF, 32'h0000_0000},
    REG_CNT_REBUILD:  '{12'h0C8, ACC_RC,  32'h0000_FFFF, 32'h0000_0000},
    REG_CNT_RECENTER: '{12'h0CC, ACC_RC,  32'h0000_FFFF, 32'h0000_0000},
    REG_CNT_RST_DIV:  '{12'h0D0, ACC_RC,  32'h0000_FFFF, 32'h0000_0000},
    REG_CNT_RST_TMO:  '{12'h0D4, ACC_RC,  32'h0000_FFFF, 32'h0000_0000},
    REG_CNT_RST_SW:   '{12'h0D8, ACC_RC,  32'h0000_FFFF, 32'h0000_0000},
    REG_DEC_LIM:      '{12'h0DC, ACC_RW,  32'h0000_FFFF, 32'h0000_2820},
    REG_SUP_ERR:      '{12'h0E0, ACC_RO,  32'hFFFF_FFFF, 32'h0000_0000},
    REG_SNR_CTRL:     '{12'h100, ACC_RW,  32'h0000_000F, 32'h0000_000A},
    REG_SNR_X:        '{12'h104, ACC_RO,  32'h0001_FFFF, 32'h0000_0000},
    REG_SNR_Y:        '{12'h108, ACC_RO,  32'h0001_FFFF, 32'h0000_0000},
    REG_TED_CTRL:     '{12'h110, ACC_RW,  32'h001F_1F01, 32'h0007_0000},
    REG_TED_WORD:     '{12'h114, ACC_RO,  32'h0000_FFFF, 32'h0000_0000},
    REG_TED_INTEG:    '{12'h118, ACC_RO,  32'hFFFF_FFFF, 32'h0000_0000},
    REG_PRBS_CTRL:    '{12'h120, ACC_RW,  PrbsCtrlFields,   32'h0000_0003},
    REG_PRBS_STATUS:  '{12'h124, ACC_RO,  PrbsStatusFields, 32'h0000_0000},
    REG_PRBS_ERR_X:   '{12'h128, ACC_RC,  PrbsErrFields,    32'h0000_0000},
    REG_PRBS_ERR_Y:   '{12'h12C, ACC_RC,  PrbsErrFields,    32'h0000_0000},
    REG_SNAP_PHASE:   '{12'h500, ACC_RO,  32'h0000_0001, 32'h0000_0000},
    REG_LOAD_PHASE:   '{12'h900, ACC_RW,  32'h0000_0001, 32'h0000_0000}
  };
  // verilog_format: on

  // Build identification
  // verilog_format: off
  localparam word_t BuildWord = (word_t'(P)            << BuildPLsb)
                              | (word_t'(G)            << BuildGLsb)
                              | (word_t'(CFG.SUBBLOCK) << BuildBLsb)
                              | (word_t'(CFG.EN_16QAM) << Build16QamBit)
                              | (word_t'(CFG.EN_PRBS)  << BuildPrbsBit)
                              | (word_t'(CFG.NUM_TAPS) << BuildTapsLsb);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Configuration words to the run-time set
  // ---------------------------------------------------------------------------

  function automatic word_array_t reset_words();
    word_array_t words;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      words[r] = RegMap[r].reset & RegMap[r].fields;
    end
    return words;
  endfunction

  localparam nnq_rcfg_t RcfgReset = cfg_from_words(reset_words());

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [NumRegs-1:0]    hit;
    logic                  snap_tap;
    logic                  load_tap;
    logic [FilterIdxW-1:0] filter;
    logic [TapIdxW-1:0]    tap;
    logic                  error;
  } decode_t;

  decode_t decode;

  logic tap_word_ok;

  assign tap_word_ok = apb_i.paddr[1:0] == 2'b00 && 32'(apb_i.paddr[2+:TapIdxW]) < NNQ_NUM_TAPS;

  always_comb begin
    decode          = '0;
    decode.filter   = apb_i.paddr[2+TapIdxW+:FilterIdxW];
    decode.tap      = apb_i.paddr[2+:TapIdxW];
    decode.snap_tap = tap_word_ok && apb_i.paddr[AddrW-1:WindowLsb] == SnapTapWindow;
    decode.load_tap = tap_word_ok && apb_i.paddr[AddrW-1:WindowLsb] == LoadTapWindow;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      decode.hit[r] = apb_i.paddr == RegMap[r].offset;
    end

    // A build without 16QAM refuses the whole CTRL write that sets FMT
    decode.error = !(|decode.hit || decode.snap_tap || decode.load_tap)
        || (!CFG.EN_16QAM && apb_i.pwrite && decode.hit[REG_CTRL]
            && apb_i.pstrb[CtrlFmtBit/8] && apb_i.pwdata[CtrlFmtBit]);
  end

  // ---------------------------------------------------------------------------
  // APB4 port
  // ---------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // A write is known by write_ok alone
  decode_t             decode_q;
  logic                write_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                complete;
  logic                ready_q;
  logic    [StrbW-1:0] strb_q;
  word_t               read_data;
  logic                write_ok;
  word_t               byte_mask;
  word_t               write_data;

  nnq_apb_slave #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .decode_t (decode_t),
      .DATA_W   (DataW)
  ) u_apb (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_i      (apb_i),
      .apb_o      (apb_o),
      .decode_i   (decode),
      .error_i    (decode.error),
      .read_data_i(read_data),
      .ready_o    (ready_q),
      .decode_o   (decode_q),
      .write_o    (write_q),
      .strb_o     (strb_q),
      .wdata_o    (write_data),
      .byte_mask_o(byte_mask),
      .complete_o (complete),
      .write_ok_o (write_ok)
  );

  // ---------------------------------------------------------------------------
  // Read-write storage
  // ---------------------------------------------------------------------------

  word_t words_q[NumRegs];

  for (genvar r = 0; r < NumRegs; r++) begin : g_word
    if (RegMap[r].access == ACC_RW) begin : g_rw
      localparam word_t Fields = RegMap[r].fields;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          words_q[r] <= RegMap[r].reset & Fields;
        end else if (write_ok && decode_q.hit[r]) begin
          words_q[r] <= (words_q[r] & ~(byte_mask & Fields)) | (write_data & byte_mask & Fields);
        end
      end
    end else begin : g_none
      assign words_q[r] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  logic      [DataW-1:0] cmd_bits;
  logic                  commit;
  logic                  activate;
  logic                  pending_q;
  logic                  activated_q;
  logic                  snap_now;
  logic                  write_next;
  logic                  load_cmd_q;
  logic                  restart_cmd_q;
  logic                  load_req_q;
  nnq_rcfg_t             shadow_cfg;
  nnq_rcfg_t             staging_q;
  nnq_rcfg_t             active_q;

  assign cmd_bits   = (write_ok && decode_q.hit[REG_CMD]) ? (write_data & byte_mask) : '0;
  assign commit     = cmd_bits[CmdCommitBit];
  // The beat valid comes straight from the port. A commit needs a completed
  // write, so pending_q is never set while the ports are not ready.
  assign activate   = pending_q && adc_valid_i;
  assign shadow_cfg = cfg_from_words(words_q);

  // Staging and active sets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q   <= RcfgReset;
      active_q    <= RcfgReset;
      pending_q   <= 1'b0;
      activated_q <= 1'b0;
    end else begin
      if (commit) begin
        staging_q <= shadow_cfg;
      end
      if (activate) begin
        active_q <= staging_q;
      end
      pending_q   <= commit || (pending_q && !adc_valid_i);
      activated_q <= activate;
    end
  end

  assign rcfg_o          = active_q;
  assign cfg_activated_o = activated_q;

  // The tap load and restart go to the supervisor in the cycle the write
  // completes, from flops set by the bus one cycle before as write_ok is, so
  // that its own flops take them with no path from the bus. The tap update
  // sees the load one cycle later, with the supervisor's action.
  assign write_next      = apb_i.psel && apb_i.pwrite && !complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_cmd_q    <= 1'b0;
      restart_cmd_q <= 1'b0;
      load_req_q    <= 1'b0;
    end else begin
      load_cmd_q    <= write_next && decode.hit[REG_CMD]
          && apb_i.pstrb[CmdTapLoadBit/8] && apb_i.pwdata[CmdTapLoadBit];
      restart_cmd_q <= write_next && decode.hit[REG_CMD]
          && apb_i.pstrb[CmdRestartBit/8] && apb_i.pwdata[CmdRestartBit];
      load_req_q <= load_cmd_q;
    end
  end

  // The snapshot is taken in the command's own cycle, so the next read sees it
  assign snap_now      = cmd_bits[CmdSnapshotBit];
  assign load_cmd_o    = load_cmd_q;
  assign restart_cmd_o = restart_cmd_q;
  assign load_req_o    = load_req_q;

  // ---------------------------------------------------------------------------
  // Tap snapshot and load buffer
  // ---------------------------------------------------------------------------

  word_t         tap_read_data;
  nnq_tap_t      write_tap;
  nnq_tap_t      write_tap_mask;
  logic          snap_phase;
  nnq_tap_bank_t load_taps;

  // Each tap component is split over two byte lanes
  assign write_tap.re      = write_data[0+:NNQ_TAP_W];
  assign write_tap.im      = write_data[TapHalfW+:NNQ_TAP_W];
  assign write_tap_mask.re = byte_mask[0+:NNQ_TAP_W];
  assign write_tap_mask.im = byte_mask[TapHalfW+:NNQ_TAP_W];

  nnq_regs_taps u_taps (
      .clk          (clk),
      .rst_n        (rst_n),
      .snap_i       (snap_now),
      .tap_bank_i   (tap_bank_i),
      .load_write_i (write_ok && decode_q.load_tap),
      .filter_i     (decode_q.filter),
      .tap_i        (decode_q.tap),
      .write_tap_i  (write_tap),
      .write_mask_i (write_tap_mask),
      .read_filter_i(decode_q.filter),
      .read_tap_i   (decode_q.tap),
      .snap_read_i  (decode_q.snap_tap),
      .load_read_i  (decode_q.load_tap),
      .read_data_o  (tap_read_data),
      .snap_phase_o (snap_phase),
      .load_taps_o  (load_taps)
  );

  assign load_set_o.taps  = load_taps;
  assign load_set_o.phase = words_q[REG_LOAD_PHASE][0];

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  logic [NNQ_EVT_W-1:0] irq_raw_q;
  logic [NNQ_EVT_W-1:0] irq_enable;
  logic [NNQ_EVT_W-1:0] irq_status;
  logic [NNQ_EVT_W-1:0] irq_clear;

  assign irq_enable = words_q[REG_IRQ_ENABLE][NNQ_EVT_W-1:0];
  assign irq_status = irq_raw_q & irq_enable;
  assign irq_clear  = (write_ok && decode_q.hit[REG_IRQ_STATUS])
      ? (write_data[NNQ_EVT_W-1:0] & byte_mask[NNQ_EVT_W-1:0]) : '0;

  // An event in the clock of its clear keeps the bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_raw_q <= '0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~irq_clear) | events_i;
    end
  end

  assign irq_o = |irq_status;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------

  localparam int unsigned NumCounters = NNQ_EVT_RESTART_SW + 1;
  localparam int unsigned CountW = NNQ_SUP_CNT_W;

  typedef logic [CountW-1:0] count_t;

  // Counter of each event bit
  // verilog_format: off
  localparam reg_e CounterReg[NumCounters] = '{
    NNQ_EVT_LOCK_GAINED: REG_CNT_LOCK,
    NNQ_EVT_LOCK_LOST:   REG_CNT_UNLOCK,
    NNQ_EVT_REBUILD:     REG_CNT_REBUILD,
    NNQ_EVT_RECENTER:    REG_CNT_RECENTER,
    NNQ_EVT_RESTART_DIV: REG_CNT_RST_DIV,
    NNQ_EVT_RESTART_TMO: REG_CNT_RST_TMO,
    NNQ_EVT_RESTART_SW:  REG_CNT_RST_SW
  };
  // verilog_format: on

  count_t [NumCounters-1:0] counter_q;
  logic   [NumCounters-1:0] counter_clear;

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    assign counter_clear[i] = write_ok && decode_q.hit[CounterReg[i]];
  end

  nnq_regs_counters #(
      .NUM_COUNTERS(NumCounters)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .events_i    (events_i[NumCounters-1:0]),
      .clear_i     (counter_clear),
      .clear_mask_i(byte_mask[CountW-1:0]),
      .count_o     (counter_q)
  );

  // ---------------------------------------------------------------------------
  // PRBS error counter clears
  // ---------------------------------------------------------------------------

  // The checker clears a whole count, so only a write with every strobe set
  // clears it. A partial write leaves the count alone to avoid losing bytes
  // it did not select. The clear is set by the bus one cycle ahead, as the
  // commands are, so it leaves the unit from a flop.
  logic [NNQ_POLS-1:0] prbs_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_clear_q <= '0;
    end else begin
      for (int unsigned pol = 0; pol < NNQ_POLS; pol++) begin
        prbs_clear_q[pol] <= CFG.EN_PRBS && write_next && decode.hit[PrbsErrReg[pol]] && &apb_i.pstrb;
      end
    end
  end

  assign prbs_clear_o = prbs_clear_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  word_t reg_value[NumRegs];

  always_comb begin
    for (int unsigned r = 0; r < NumRegs; r++) begin
      reg_value[r] = words_q[r];
    end
    reg_value[REG_ID]                                           = NNQ_BLOCK_ID;
    reg_value[REG_BUILD]                                        = BuildWord;
    reg_value[REG_STATUS]                                       = '0;
    reg_value[REG_STATUS][StatusPendingBit]                     = pending_q;
    reg_value[REG_STATUS][StatusLockBit]                        = lock_i;
    reg_value[REG_STATUS][StatusLosBit]                         = los_i;
    reg_value[REG_STATUS][StatusSupLsb+:$bits(nnq_sup_state_e)] = sup_state_i;
    reg_value[REG_IRQ_STATUS]                                   = word_t'(irq_status);
    reg_value[REG_IRQ_RAW]                                      = word_t'(irq_raw_q);
    reg_value[REG_SUP_ERR]                                      = sup_err_i;
    reg_value[REG_SNAP_PHASE]                                   = word_t'(snap_phase);
    reg_value[REG_TED_WORD]                                     = word_t'(ted_word_i);
    reg_value[REG_TED_INTEG]                                    = word_t'(ted_integ_i);
    reg_value[REG_PRBS_STATUS]                                  = word_t'(prbs_sync_i);
    for (int unsigned pol = 0; pol < NNQ_POLS; pol++) begin
      reg_value[SnrReg[pol]]              = '0;
      reg_value[SnrReg[pol]][SNR_W-1:0]   = snr_i[pol];
      reg_value[SnrReg[pol]][SnrValidBit] = snr_valid_i;
      reg_value[PrbsErrReg[pol]]          = word_t'(prbs_count_i[pol]);
    end
    for (int unsigned i = 0; i < NumCounters; i++) begin
      reg_value[CounterReg[i]] = word_t'(counter_q[i]);
    end
  end

  // A read completes in its second access cycle, so the whole read mux is
  // formed in the first one from the decode of the setup phase, and no path
  // runs from the bus address to the read data register.
  always_comb begin
    read_data = tap_read_data;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      read_data |= decode_q.hit[r] ? reg_value[r] & RegMap[r].fields : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (G <= NNQ_GRAD_MAX && G > 0 && P % G == 0)
    else $fatal(1, "GRAD_SYMS %0d does not fit SYMS_PER_CLK %0d", G, P);
  end

  // Antecedents that look back also test the sampled reset, because disable
  // iff sees the current reset, which is already released at the release edge.

  // verilog_format: off
  a_read_decode_current : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && apb_i.psel && apb_i.penable && !apb_i.pwrite |-> decode_q == decode
  );

  a_decode_onehot : assert property (
    @(posedge clk) disable iff (!rst_n)
    apb_i.psel |-> $onehot0({decode.hit, decode.snap_tap, decode.load_tap})
  );

  a_pending_clears_on_activation : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $fell(pending_q) |-> $past(adc_valid_i && !commit)
  );

  a_pending_sets_on_commit : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $rose(pending_q) |-> $past(commit)
  );

  a_pending_only_when_ready : assert property (
    @(posedge clk) disable iff (!rst_n)
    pending_q |-> ready_q
  );

  a_activation_source : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && cfg_activated_o |-> $past(pending_q && adc_valid_i)
  );

  a_active_changes_on_activation : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && !cfg_activated_o |-> rcfg_o == $past(rcfg_o)
  );

  a_load_cmd_predicted : assert property (
    @(posedge clk) disable iff (!rst_n)
    load_cmd_o == cmd_bits[CmdTapLoadBit]
  );

  a_restart_cmd_predicted : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_cmd_o == cmd_bits[CmdRestartBit]
  );

  a_load_after_command : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && load_req_o |-> $past(write_ok && decode_q.hit[REG_CMD])
  );

  a_event_sets_raw : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && events_i != '0 |=> (irq_raw_q & $past(events_i)) == $past(events_i)
  );

  a_irq_level : assert property (
    @(posedge clk) irq_o == |(irq_raw_q & irq_enable)
  );

  // From the second edge in reset, so a start state that saw no reset edge passes
  a_irq_low_in_reset : assert property (
    @(posedge clk) !rst_n ##1 !rst_n |-> !irq_o
  );

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_prbs_clear_check
    a_prbs_clear_on_full_write : assert property (
      @(posedge clk) disable iff (!rst_n)
      prbs_clear_o[pol] == (CFG.EN_PRBS && write_ok && decode_q.hit[PrbsErrReg[pol]] && strb_q == '1)
    );
  end

  // DEC_LIM is kept in every build, with only its two low bytes stored
  a_dec_lim_fields : assert property (
    @(posedge clk) disable iff (!rst_n)
    words_q[REG_DEC_LIM][DataW-1:2*8] == '0
  );

  if (!CFG.EN_16QAM) begin : g_no_16qam
    a_no_fmt_without_16qam : assert property (
      @(posedge clk) disable iff (!rst_n)
      !words_q[REG_CTRL][CtrlFmtBit] && rcfg_o.fmt == NNQ_FMT_QPSK
    );
  end
  // verilog_format: on
`endif

endmodule
