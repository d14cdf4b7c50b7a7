// =============================================================================
// nnq_regs_pkg.sv : register names, field positions and words to configuration
// =============================================================================

package nnq_regs_pkg;

  import nnq_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  localparam int unsigned DataW = NNQ_APB_DW;
  localparam int unsigned AddrW = NNQ_APB_AW;
  localparam int unsigned StrbW = NNQ_APB_DW / 8;

  typedef logic [DataW-1:0] word_t;
  typedef logic [AddrW-1:0] addr_t;

  typedef enum int unsigned {
    REG_ID,
    REG_BUILD,
    REG_CMD,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_IRQ_RAW,
    REG_CTRL,
    REG_INGEST,
    REG_AGC_TARGET,
    REG_LOS_CTRL,
    REG_SKEW_XI,
    REG_SKEW_XQ,
    REG_SKEW_YI,
    REG_SKEW_YQ,
    REG_STEP,
    REG_R2_QPSK,
    REG_R2_16QAM,
    REG_RDE_R1,
    REG_RDE_R2,
    REG_RDE_R3,
    REG_RDE_TH12,
    REG_RDE_TH23,
    REG_GRAD_POS0,
    REG_GRAD_POS1,
    REG_CR,
    REG_SUP_CTRL,
    REG_LOCK_TH,
    REG_UNLOCK_TH,
    REG_SUP_TH,
    REG_NORM_MAX,
    REG_NORM_MIN,
    REG_PWR_MIN,
    REG_DISP_LIM,
    REG_CNT_LOCK,
    REG_CNT_UNLOCK,
    REG_CNT_REBUILD,
    REG_CNT_RECENTER,
    REG_CNT_RST_DIV,
    REG_CNT_RST_TMO,
    REG_CNT_RST_SW,
    REG_DEC_LIM,
    REG_SUP_ERR,
    REG_SNR_CTRL,
    REG_SNR_X,
    REG_SNR_Y,
    REG_TED_CTRL,
    REG_TED_WORD,
    REG_TED_INTEG,
    REG_PRBS_CTRL,
    REG_PRBS_STATUS,
    REG_PRBS_ERR_X,
    REG_PRBS_ERR_Y,
    REG_SNAP_PHASE,
    REG_LOAD_PHASE,
    REG_COUNT
  } reg_e;

  localparam int unsigned NumRegs = REG_COUNT;

  typedef enum logic [2:0] {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C,
    ACC_RC
  } access_e;

  typedef struct packed {
    addr_t offset;
    access_e access;
    word_t fields;
    word_t reset;
  } reg_desc_t;

  // Monitor registers of each polarization
  localparam reg_e SnrReg[NNQ_POLS] = '{REG_SNR_X, REG_SNR_Y};
  localparam reg_e PrbsErrReg[NNQ_POLS] = '{REG_PRBS_ERR_X, REG_PRBS_ERR_Y};

  // Tap window decode
  // verilog_format: off
  localparam int unsigned        TapIdxW       = 4;
  localparam int unsigned        FilterIdxW    = 2;
  localparam int unsigned        WindowLsb     = 2 + TapIdxW + FilterIdxW;
  localparam int unsigned        WindowW       = AddrW - WindowLsb;
  localparam logic [WindowW-1:0] SnapTapWindow = 4'h4;
  localparam logic [WindowW-1:0] LoadTapWindow = 4'h8;
  localparam int unsigned        TapHalfW      = DataW / 2;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned CmdCommitBit     = 0;
  localparam int unsigned CmdSnapshotBit   = 1;
  localparam int unsigned CmdTapLoadBit    = 2;
  localparam int unsigned CmdRestartBit    = 3;

  localparam int unsigned StatusPendingBit = 0;
  localparam int unsigned StatusLockBit    = 1;
  localparam int unsigned StatusLosBit     = 2;
  localparam int unsigned StatusSupLsb     = 4;

  localparam int unsigned CtrlFmtBit       = 0;
  localparam int unsigned CtrlFreezeBit    = 1;
  localparam int unsigned CtrlCrBypassBit  = 2;
  localparam int unsigned CtrlLeakEnBit    = 3;
  localparam int unsigned CtrlDcEnBit      = 4;
  localparam int unsigned CtrlAgcEnBit     = 5;
  localparam int unsigned CtrlFreqEnBit    = 6;

  localparam int unsigned DcShiftLsb       = 0;
  localparam int unsigned AgcShiftLsb      = 8;
  localparam int unsigned AgcGainLsb       = 16;
  localparam int unsigned StepAcqLsb       = 0;
  localparam int unsigned StepTrkLsb       = 8;
  localparam int unsigned LeakShiftLsb     = 16;
  localparam int unsigned AgcTargetW       = 16;
  localparam int unsigned LosFloorLsb      = 0;
  localparam int unsigned LosCountLsb      = 16;
  localparam int unsigned FreqShiftLsb     = 0;
  localparam int unsigned QamScaleLsb      = 8;
  localparam int unsigned GradPosStride    = 8;

  localparam int unsigned WinLog2Lsb       = 0;
  localparam int unsigned AutoEnBit        = 4;
  localparam int unsigned LockCountLsb     = 8;
  localparam int unsigned AcqTimeoutLsb    = 16;
  localparam int unsigned CorrThLsb        = 0;
  localparam int unsigned DetThLsb         = 8;
  localparam int unsigned WalkThLsb        = 16;
  localparam int unsigned GoodQpskLsb      = 0;
  localparam int unsigned KeepQpskLsb      = 8;
  localparam int unsigned Good16QamLsb     = 16;
  localparam int unsigned Keep16QamLsb     = 24;
  localparam int unsigned DecGoodLsb       = 0;
  localparam int unsigned DecKeepLsb       = 8;

  localparam int unsigned SnrLog2Lsb       = 0;
  localparam int unsigned SnrValidBit      = 16;
  localparam int unsigned TedEnBit         = 0;
  localparam int unsigned KpShiftLsb       = 8;
  localparam int unsigned KiShiftLsb       = 16;
  localparam int unsigned PrbsPolyLsb      = 0;
  localparam int unsigned PrbsInvBit       = 4;

  localparam int unsigned BuildPLsb        = 0;
  localparam int unsigned BuildGLsb        = 8;
  localparam int unsigned BuildBLsb        = 12;
  localparam int unsigned Build16QamBit    = 16;
  localparam int unsigned BuildPrbsBit     = 17;
  localparam int unsigned BuildTapsLsb     = 20;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Configuration words to the run-time set
  // ---------------------------------------------------------------------------

  localparam int unsigned PosPerWord = DataW / 8;

  typedef word_t word_array_t[NumRegs];

  function automatic nnq_rcfg_t cfg_from_words(word_array_t words);
    nnq_rcfg_t cfg;
    cfg                   = '0;
    cfg.fmt               = nnq_fmt_e'(words[REG_CTRL][CtrlFmtBit]);
    cfg.freeze            = words[REG_CTRL][CtrlFreezeBit];
    cfg.cr_bypass         = words[REG_CTRL][CtrlCrBypassBit];
    cfg.leak_en           = words[REG_CTRL][CtrlLeakEnBit];
    cfg.dc_en             = words[REG_CTRL][CtrlDcEnBit];
    cfg.agc_en            = words[REG_CTRL][CtrlAgcEnBit];
    cfg.freq_en           = words[REG_CTRL][CtrlFreqEnBit];
    cfg.dc_shift          = words[REG_INGEST][DcShiftLsb+:NNQ_SHIFT_W];
    cfg.agc_shift         = words[REG_INGEST][AgcShiftLsb+:NNQ_SHIFT_W];
    cfg.agc_gain          = words[REG_INGEST][AgcGainLsb+:NNQ_GAIN_W];
    cfg.agc_target        = words[REG_AGC_TARGET][AgcTargetW-1:0];
    cfg.los_floor         = words[REG_LOS_CTRL][LosFloorLsb+:$bits(cfg.los_floor)];
    cfg.los_count         = words[REG_LOS_CTRL][LosCountLsb+:$bits(cfg.los_count)];
    cfg.skew[NNQ_LANE_XI] = words[REG_SKEW_XI][NNQ_SKEW_W-1:0];
    cfg.skew[NNQ_LANE_XQ] = words[REG_SKEW_XQ][NNQ_SKEW_W-1:0];
    cfg.skew[NNQ_LANE_YI] = words[REG_SKEW_YI][NNQ_SKEW_W-1:0];
    cfg.skew[NNQ_LANE_YQ] = words[REG_SKEW_YQ][NNQ_SKEW_W-1:0];
    cfg.step_acq          = words[REG_STEP][StepAcqLsb+:NNQ_SHIFT_W];
    cfg.step_trk          = words[REG_STEP][StepTrkLsb+:NNQ_SHIFT_W];
    cfg.leak_shift        = words[REG_STEP][LeakShiftLsb+:NNQ_SHIFT_W];
    cfg.r2_qpsk           = words[REG_R2_QPSK][NNQ_R2_W-1:0];
    cfg.r2_16qam          = words[REG_R2_16QAM][NNQ_R2_W-1:0];
    cfg.rde_r1            = words[REG_RDE_R1][NNQ_R2_W-1:0];
    cfg.rde_r2            = words[REG_RDE_R2][NNQ_R2_W-1:0];
    cfg.rde_r3            = words[REG_RDE_R3][NNQ_R2_W-1:0];
    cfg.rde_th12          = words[REG_RDE_TH12][NNQ_R2_W-1:0];
    cfg.rde_th23          = words[REG_RDE_TH23][NNQ_R2_W-1:0];
    for (int unsigned slot = 0; slot < PosPerWord; slot++) begin
      cfg.grad_pos[slot] = words[REG_GRAD_POS0][GradPosStride*slot+:NNQ_POS_W];
      cfg.grad_pos[PosPerWord+slot] = words[REG_GRAD_POS1][GradPosStride*slot+:NNQ_POS_W];
    end
    cfg.freq_shift      = words[REG_CR][FreqShiftLsb+:$bits(cfg.freq_shift)];
    cfg.qam_scale       = words[REG_CR][QamScaleLsb+:$bits(cfg.qam_scale)];
    cfg.win_log2        = words[REG_SUP_CTRL][WinLog2Lsb+:$bits(cfg.win_log2)];
    cfg.auto_en         = words[REG_SUP_CTRL][AutoEnBit];
    cfg.lock_count      = words[REG_SUP_CTRL][LockCountLsb+:$bits(cfg.lock_count)];
    cfg.acq_timeout     = words[REG_SUP_CTRL][AcqTimeoutLsb+:$bits(cfg.acq_timeout)];
    cfg.lock_th         = words[REG_LOCK_TH];
    cfg.unlock_th       = words[REG_UNLOCK_TH];
    cfg.t_corr          = words[REG_SUP_TH][CorrThLsb+:$bits(cfg.t_corr)];
    cfg.t_det           = words[REG_SUP_TH][DetThLsb+:$bits(cfg.t_det)];
    cfg.t_walk          = words[REG_SUP_TH][WalkThLsb+:$bits(cfg.t_walk)];
    cfg.norm_max        = words[REG_NORM_MAX][$bits(cfg.norm_max)-1:0];
    cfg.norm_min        = words[REG_NORM_MIN][$bits(cfg.norm_min)-1:0];
    cfg.pwr_min         = words[REG_PWR_MIN];
    cfg.disp_good_qpsk  = words[REG_DISP_LIM][GoodQpskLsb+:$bits(cfg.disp_good_qpsk)];
    cfg.disp_keep_qpsk  = words[REG_DISP_LIM][KeepQpskLsb+:$bits(cfg.disp_keep_qpsk)];
    cfg.disp_good_16qam = words[REG_DISP_LIM][Good16QamLsb+:$bits(cfg.disp_good_16qam)];
    cfg.disp_keep_16qam = words[REG_DISP_LIM][Keep16QamLsb+:$bits(cfg.disp_keep_16qam)];
    cfg.dec_good        = words[REG_DEC_LIM][DecGoodLsb+:$bits(cfg.dec_good)];
    cfg.dec_keep        = words[REG_DEC_LIM][DecKeepLsb+:$bits(cfg.dec_keep)];
    cfg.snr_log2        = words[REG_SNR_CTRL][SnrLog2Lsb+:$bits(cfg.snr_log2)];
    cfg.ted_en          = words[REG_TED_CTRL][TedEnBit];
    cfg.kp_shift        = words[REG_TED_CTRL][KpShiftLsb+:NNQ_SHIFT_W];
    cfg.ki_shift        = words[REG_TED_CTRL][KiShiftLsb+:NNQ_SHIFT_W];
    cfg.prbs_poly       = words[REG_PRBS_CTRL][PrbsPolyLsb+:$bits(cfg.prbs_poly)];
    cfg.prbs_inv        = words[REG_PRBS_CTRL][PrbsInvBit];
    return cfg;
  endfunction

endpackage
