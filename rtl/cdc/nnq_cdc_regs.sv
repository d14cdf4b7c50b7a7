// =============================================================================
// nnq_cdc_regs.sv : compensator APB4 register file
// =============================================================================

module nnq_cdc_regs
  import nnq_cdc_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG       = NNQ_CDC_CFG_DEFAULT,
    parameter  type          apb_req_t = nnq_pkg::nnq_apb_req_t,
    parameter  type          apb_rsp_t = nnq_pkg::nnq_apb_rsp_t,
    localparam int unsigned  N         = CFG.FFT_SIZE,
    localparam int unsigned  BinW      = $clog2(N),
    localparam int unsigned  StrbW     = nnq_pkg::NNQ_APB_DW / 8
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // APB4 slave
    // verilator lint_off UNUSEDSIGNAL
    // PPROT is ignored
    input  apb_req_t apb_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t apb_o,

    // Engine and coefficient bank
    output nnq_cdc_commit_t                       commit_o,
    input  logic                                  engine_busy_i,
    input  logic                                  engine_done_i,
    input  logic                                  swap_pending_i,
    input  nnq_cdc_src_e                          swap_source_i,
    input  logic            [NNQ_CDC_STAMP_W-1:0] swap_count_i,
    // verilator lint_off UNUSEDSIGNAL
    // The stamp of the tag is not read
    input  nnq_cdc_tag_t                          take_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                  stage_write_o,
    output logic            [           BinW-1:0] stage_addr_o,
    output nnq_cdc_coef_t                         stage_data_o,
    output logic            [          StrbW-1:0] stage_strb_o,
    output logic                                  swap_request_o,
    output logic            [           BinW-1:0] active_addr_o,
    input  nnq_cdc_coef_t                         active_data_i,

    // Dispersion monitor
    output nnq_cdc_mon_cfg_t mon_cfg_o,
    output logic             mon_restart_o,
    input  nnq_cdc_mon_res_t mon_res_i,
    input  logic             mon_done_i,

    // Saturation counters
    input  logic [NNQ_CDC_POLS-1:0][NNQ_CDC_SATCNT_W-1:0] sat_count_i,
    output logic [NNQ_CDC_POLS-1:0]                       sat_clear_o,
    input  logic                                          sat_event_i,

    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam int unsigned DataW = nnq_pkg::NNQ_APB_DW;
  localparam int unsigned AddrW = nnq_pkg::NNQ_APB_AW;
  localparam int unsigned S = cdc_samples(CFG);
  localparam int unsigned PairW = $clog2(N / 4);

  typedef logic [DataW-1:0] word_t;
  typedef logic [AddrW-1:0] addr_t;

  typedef enum int unsigned {
    REG_ID,
    REG_BUILD,
    REG_CMD,
    REG_STATUS,
    REG_BETA,
    REG_GAIN,
    REG_STG_ADDR,
    REG_STG_DATA,
    REG_ACT_ADDR,
    REG_ACT_DATA,
    REG_MON_CTRL,
    REG_MON_STATUS,
    REG_MON_X_LO,
    REG_MON_X_HI,
    REG_MON_Y_LO,
    REG_MON_Y_HI,
    REG_SAT_X,
    REG_SAT_Y,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_MON_SEL0
  } reg_e;

  localparam int unsigned NumRegs = int'(REG_MON_SEL0) + NNQ_CDC_MON_SELS;

  typedef enum logic [2:0] {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C,
    ACC_RC
  } access_e;

  // fields: the bits that are stored or read, reset: their value after reset
  typedef struct packed {
    addr_t offset;
    access_e access;
    word_t fields;
    word_t reset;
  } reg_desc_t;

  // Field positions
  localparam int unsigned CmdCommitBit = 0;
  localparam int unsigned CmdSwapBit = 1;
  localparam int unsigned BuildSLsb = 8;
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusPendingBit = 1;
  localparam int unsigned StatusSourceLsb = 2;
  localparam int unsigned StatusCountLsb = 8;
  localparam int unsigned CoefImLsb = 16;
  localparam int unsigned MonCtrlEnBit = 0;
  localparam int unsigned MonCtrlLog2Lsb = 8;
  localparam int unsigned MonStatusStampLsb = 16;
  localparam int unsigned MonSelEnBit = 8;
  localparam int unsigned HiW = NNQ_CDC_MON_ACC_W - DataW;

  localparam word_t BuildWord = word_t'($clog2(N)) | (word_t'(S) << BuildSLsb);
  localparam word_t AddrFields = word_t'(N - 1);
  localparam word_t CoefFields = word_t'({
    {NNQ_CDC_COEF_W{1'b1}}, {(CoefImLsb - NNQ_CDC_COEF_W) {1'b0}}, {NNQ_CDC_COEF_W{1'b1}}
  });
  localparam word_t MonSelFields = (word_t'(1) << MonSelEnBit) | word_t'((1 << PairW) - 1);
  localparam word_t MonCtrlReset = word_t'(NNQ_CDC_MON_T_RESET) << MonCtrlLog2Lsb;

  function automatic reg_desc_t [NumRegs-1:0] build_map();
    reg_desc_t [NumRegs-1:0] map;
    // verilog_format: off
    //                      offset                  access   fields         reset
    map[REG_ID]         = '{NNQ_CDC_REG_ID,         ACC_RO,  32'hFFFF_FFFF, 32'h0};
    map[REG_BUILD]      = '{NNQ_CDC_REG_BUILD,      ACC_RO,  32'h0000_FF0F, 32'h0};
    map[REG_CMD]        = '{NNQ_CDC_REG_CMD,        ACC_WO,  32'h0000_0003, 32'h0};
    map[REG_STATUS]     = '{NNQ_CDC_REG_STATUS,     ACC_RO,  32'h0000_FF0F, 32'h0};
    map[REG_BETA]       = '{NNQ_CDC_REG_BETA,       ACC_RW,  32'h000F_FFFF, 32'h0};
    map[REG_GAIN]       = '{NNQ_CDC_REG_GAIN,       ACC_RW,  32'h0000_07FF, 32'h400};
    map[REG_STG_ADDR]   = '{NNQ_CDC_REG_STG_ADDR,   ACC_RW,  AddrFields,    32'h0};
    map[REG_STG_DATA]   = '{NNQ_CDC_REG_STG_DATA,   ACC_WO,  CoefFields,    32'h0};
    map[REG_ACT_ADDR]   = '{NNQ_CDC_REG_ACT_ADDR,   ACC_RW,  AddrFields,    32'h0};
    map[REG_ACT_DATA]   = '{NNQ_CDC_REG_ACT_DATA,   ACC_RO,  CoefFields,    32'h0};
    map[REG_MON_CTRL]   = '{NNQ_CDC_REG_MON_CTRL,   ACC_RW,  32'h0000_0F01, MonCtrlReset};
    map[REG_MON_STATUS] = '{NNQ_CDC_REG_MON_STATUS, ACC_RO,  32'h00FF_FFFF, 32'h0};
    map[REG_MON_X_LO]   = '{NNQ_CDC_REG_MON_X_LO,   ACC_RO,  32'hFFFF_FFFF, 32'h0};
    map[REG_MON_X_HI]   = '{NNQ_CDC_REG_MON_X_HI,   ACC_RO,  32'h0000_FFFF, 32'h0};
    map[REG_MON_Y_LO]   = '{NNQ_CDC_REG_MON_Y_LO,   ACC_RO,  32'hFFFF_FFFF, 32'h0};
    map[REG_MON_Y_HI]   = '{NNQ_CDC_REG_MON_Y_HI,   ACC_RO,  32'h0000_FFFF, 32'h0};
    map[REG_SAT_X]      = '{NNQ_CDC_REG_SAT_X,      ACC_RC,  32'hFFFF_FFFF, 32'h0};
    map[REG_SAT_Y]      = '{NNQ_CDC_REG_SAT_Y,      ACC_RC,  32'hFFFF_FFFF, 32'h0};
    map[REG_IRQ_STATUS] = '{NNQ_CDC_REG_IRQ_STATUS, ACC_W1C, 32'h0000_000F, 32'h0};
    map[REG_IRQ_ENABLE] = '{NNQ_CDC_REG_IRQ_ENABLE, ACC_RW,  32'h0000_000F, 32'h0};
    // verilog_format: on
    for (int unsigned s = 0; s < NNQ_CDC_MON_SELS; s++) begin
      map[int'(REG_MON_SEL0)+s] = '{NNQ_CDC_REG_MON_SEL + addr_t'(4 * s), ACC_RW, MonSelFields, '0};
    end
    return map;
  endfunction

  localparam reg_desc_t [NumRegs-1:0] RegMap = build_map();

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [NumRegs-1:0] hit;
    logic               error;
    logic               refusable;
  } decode_t;

  decode_t decode;
  logic    cmd_both;

  // A CMD write without byte 0 carries neither bit
  assign cmd_both = apb_i.pstrb[0] && apb_i.pwdata[CmdCommitBit] && apb_i.pwdata[CmdSwapBit];

  // Staging writes and swap requests can be refused, see the lock below
  always_comb begin
    for (int unsigned r = 0; r < NumRegs; r++) begin
      decode.hit[r] = apb_i.paddr == RegMap[r].offset;
    end
    decode.error = !(|decode.hit) || (apb_i.pwrite && decode.hit[REG_CMD] && cmd_both);
    decode.refusable = apb_i.pwrite && (decode.hit[REG_STG_DATA]
        || (decode.hit[REG_CMD] && apb_i.pstrb[0] && apb_i.pwdata[CmdSwapBit]));
  end

  // ---------------------------------------------------------------------------
  // Staging set lock
  // ---------------------------------------------------------------------------

  // pslverr_o must come from a flop, yet a refusal depends on BUSY and PENDING
  // in the completing cycle. Both are predicted from the cycle before: a
  // commit or a run keeps the engine busy or leaves a swap pending, and only
  // a swap releases a pending set.
  logic swap_taken;
  logic stage_locked_next;
  logic refused;

  // The swap is found here from the bank's pending flag and the tag at the
  // multiply, as the bank finds it, so that both inputs come from flops
  assign swap_taken = swap_pending_i && take_tag_i.valid && !take_tag_i.odd;

  assign stage_locked_next = commit_o.start || swap_request_o || engine_busy_i
      || (swap_pending_i && !swap_taken);
  assign refused = decode.error || (decode.refusable && stage_locked_next);

  // ---------------------------------------------------------------------------
  // APB4 port
  // ---------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // The port gates every effect with write_ok or complete
  logic                ready_q;
  // verilator lint_on UNUSEDSIGNAL
  logic  [NumRegs-1:0] hit_q;
  logic                write_q;
  logic  [  StrbW-1:0] strb_q;
  word_t               wdata_q;
  word_t               read_data;
  logic                complete;
  logic                write_ok;
  word_t               byte_mask;

  nnq_apb_slave #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .decode_t (logic [NumRegs-1:0]),
      .DATA_W   (DataW)
  ) u_apb (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_i      (apb_i),
      .apb_o      (apb_o),
      .decode_i   (decode.hit),
      .error_i    (refused),
      .read_data_i(read_data),
      .ready_o    (ready_q),
      .decode_o   (hit_q),
      .write_o    (write_q),
      .strb_o     (strb_q),
      .wdata_o    (wdata_q),
      .byte_mask_o(byte_mask),
      .complete_o (complete),
      .write_ok_o (write_ok)
  );

  // ---------------------------------------------------------------------------
  // Read-write storage
  // ---------------------------------------------------------------------------

  word_t               words_q     [NumRegs];
  logic  [NumRegs-1:0] word_write;
  logic                stage_step;
  logic                active_step;

  assign word_write  = write_ok ? hit_q : '0;
  assign stage_step  = stage_write_o;
  assign active_step = complete && !write_q && hit_q[REG_ACT_DATA];

  // STG_ADDR moves after an accepted staging write, ACT_ADDR after an active
  // read, both modulo N through their field mask
  for (genvar r = 0; r < NumRegs; r++) begin : g_word
    if (RegMap[r].access == ACC_RW) begin : g_rw
      localparam word_t Fields = RegMap[r].fields;

      logic step;

      if (r == REG_STG_ADDR) begin : g_stage_addr
        assign step = stage_step;
      end else if (r == REG_ACT_ADDR) begin : g_active_addr
        assign step = active_step;
      end else begin : g_fixed
        assign step = 1'b0;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          words_q[r] <= RegMap[r].reset & Fields;
        end else if (word_write[r]) begin
          words_q[r] <= ((words_q[r] & ~byte_mask) | (wdata_q & byte_mask)) & Fields;
        end else if (step) begin
          words_q[r] <= (words_q[r] + 1'b1) & Fields;
        end
      end
    end else begin : g_none
      assign words_q[r] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Commands and strobes
  // ---------------------------------------------------------------------------

  logic [1:0] cmd_bits;

  assign cmd_bits = (write_ok && hit_q[REG_CMD] && strb_q[0])
      ? wdata_q[CmdSwapBit:CmdCommitBit] : '0;

  // Settings of a commit are the registers as they are in its cycle
  assign commit_o.start = cmd_bits[CmdCommitBit];
  assign commit_o.beta = words_q[REG_BETA][NNQ_CDC_BETA_W-1:0];
  assign commit_o.gain = words_q[REG_GAIN][NNQ_CDC_GAIN_W-1:0];
  assign swap_request_o = cmd_bits[CmdSwapBit];

  assign stage_write_o = write_ok && hit_q[REG_STG_DATA];
  assign stage_addr_o = words_q[REG_STG_ADDR][BinW-1:0];
  assign stage_data_o.re = wdata_q[NNQ_CDC_COEF_W-1:0];
  assign stage_data_o.im = wdata_q[CoefImLsb+:NNQ_CDC_COEF_W];
  assign stage_strb_o = strb_q;

  assign active_addr_o = words_q[REG_ACT_ADDR][BinW-1:0];

  // Every completed write to a counter clears all of it
  assign sat_clear_o[NNQ_CDC_POL_X] = write_ok && hit_q[REG_SAT_X];
  assign sat_clear_o[NNQ_CDC_POL_Y] = write_ok && hit_q[REG_SAT_Y];

  // ---------------------------------------------------------------------------
  // Monitor settings
  // ---------------------------------------------------------------------------

  assign mon_cfg_o.enable = words_q[REG_MON_CTRL][MonCtrlEnBit];
  assign mon_cfg_o.log2_blocks = words_q[REG_MON_CTRL][MonCtrlLog2Lsb+:NNQ_CDC_MON_T_W];

  for (genvar s = 0; s < NNQ_CDC_MON_SELS; s++) begin : g_mon_sel
    assign mon_cfg_o.sel[s].enable = words_q[int'(REG_MON_SEL0)+s][MonSelEnBit];
    assign mon_cfg_o.sel[s].pair   = NNQ_CDC_PAIR_W'(words_q[int'(REG_MON_SEL0)+s][PairW-1:0]);
  end

  assign mon_restart_o = write_ok
      && (hit_q[REG_MON_CTRL] || |hit_q[int'(REG_MON_SEL0)+:NNQ_CDC_MON_SELS]);

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  logic [NNQ_CDC_IRQ_W-1:0] irq_status_q;
  logic [NNQ_CDC_IRQ_W-1:0] irq_enable;
  logic [NNQ_CDC_IRQ_W-1:0] irq_clear;
  logic [NNQ_CDC_IRQ_W-1:0] irq_events;
  logic                     irq_q;

  assign irq_enable = words_q[REG_IRQ_ENABLE][NNQ_CDC_IRQ_W-1:0];
  assign irq_clear = (write_ok && hit_q[REG_IRQ_STATUS] && strb_q[0])
      ? wdata_q[NNQ_CDC_IRQ_W-1:0] : '0;

  always_comb begin
    irq_events                      = '0;
    irq_events[NNQ_CDC_IRQ_ENGINE]  = engine_done_i;
    irq_events[NNQ_CDC_IRQ_SWAP]    = swap_taken;
    irq_events[NNQ_CDC_IRQ_MONITOR] = mon_done_i;
    irq_events[NNQ_CDC_IRQ_SAT]     = sat_event_i;
  end

  // An event in the cycle of its clear keeps the bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      irq_q        <= |(irq_status_q & irq_enable);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  word_t reg_value[NumRegs];

  always_comb begin
    for (int unsigned r = 0; r < NumRegs; r++) begin
      reg_value[r] = words_q[r];
    end
    reg_value[REG_ID] = NNQ_CDC_BLOCK_ID;
    reg_value[REG_BUILD] = BuildWord;
    reg_value[REG_STATUS] = '0;
    reg_value[REG_STATUS][StatusBusyBit] = engine_busy_i;
    reg_value[REG_STATUS][StatusPendingBit] = swap_pending_i;
    reg_value[REG_STATUS][StatusSourceLsb+:2] = swap_source_i;
    reg_value[REG_STATUS][StatusCountLsb+:NNQ_CDC_STAMP_W] = swap_count_i;
    reg_value[REG_ACT_DATA] = '0;
    reg_value[REG_ACT_DATA][NNQ_CDC_COEF_W-1:0] = active_data_i.re;
    reg_value[REG_ACT_DATA][CoefImLsb+:NNQ_CDC_COEF_W] = active_data_i.im;
    reg_value[REG_MON_STATUS] = word_t'(mon_res_i.count);
    reg_value[REG_MON_STATUS][MonStatusStampLsb+:NNQ_CDC_STAMP_W] = mon_res_i.stamp;
    reg_value[REG_MON_X_LO] = mon_res_i.power[NNQ_CDC_POL_X][DataW-1:0];
    reg_value[REG_MON_X_HI] = word_t'(mon_res_i.power[NNQ_CDC_POL_X][DataW+:HiW]);
    reg_value[REG_MON_Y_LO] = mon_res_i.power[NNQ_CDC_POL_Y][DataW-1:0];
    reg_value[REG_MON_Y_HI] = word_t'(mon_res_i.power[NNQ_CDC_POL_Y][DataW+:HiW]);
    reg_value[REG_SAT_X] = sat_count_i[NNQ_CDC_POL_X];
    reg_value[REG_SAT_Y] = sat_count_i[NNQ_CDC_POL_Y];
    reg_value[REG_IRQ_STATUS] = word_t'(irq_status_q);
  end

  // Write-only registers read 0, and an error reads 0 because nothing hits
  always_comb begin
    read_data = '0;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      if (RegMap[r].access != ACC_WO) begin
        read_data |= hit_q[r] ? reg_value[r] & RegMap[r].fields : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (PairW <= NNQ_CDC_PAIR_W && BinW <= 8)
    else $fatal(1, "FFT size %0d does not fit the register fields", N);
  end

  logic pulse;

  assign pulse = commit_o.start || swap_request_o || stage_write_o || mon_restart_o
      || |sat_clear_o || irq_clear != '0 || word_write != '0;

  // Antecedents that look back also test the sampled reset, because disable
  // iff sees the current reset, which is already released at the release edge.

  // verilog_format: off
  // From the second edge in reset, so a start state that saw no reset edge passes
  a_irq_low_in_reset : assert property (
    @(posedge clk) !rst_n ##1 !rst_n |-> !irq_o
  );

  a_effects_in_access_phase : assert property (
    @(posedge clk) disable iff (!rst_n)
    pulse |-> apb_i.psel && apb_i.penable && apb_o.pready && !apb_o.pslverr && write_q
  );

  a_decode_onehot : assert property (
    @(posedge clk) disable iff (!rst_n)
    apb_i.psel |-> $onehot0(decode.hit)
  );

  a_lock_predicted : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) |-> $past(stage_locked_next) == (engine_busy_i || swap_pending_i)
  );

  a_refused_when_locked : assert property (
    @(posedge clk) disable iff (!rst_n)
    complete && write_q && (engine_busy_i || swap_pending_i)
    && (hit_q[REG_STG_DATA] || (hit_q[REG_CMD] && strb_q[0] && wdata_q[CmdSwapBit]))
    |-> apb_o.pslverr
  );

  a_one_command : assert property (
    @(posedge clk) disable iff (!rst_n)
    !(commit_o.start && swap_request_o)
  );

  a_event_sets_status : assert property (
    @(posedge clk) disable iff (!rst_n)
    irq_events != '0 |=> (irq_status_q & $past(irq_events)) == $past(irq_events)
  );

  a_irq_registered : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) |-> irq_o == $past(|(irq_status_q & irq_enable))
  );
  // verilog_format: on
`endif

endmodule
