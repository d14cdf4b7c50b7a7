// =============================================================================
// nnq_cdc_pkg.sv : compensator configuration, widths and shared types
// =============================================================================

package nnq_cdc_pkg;

  import nnq_cdc_sin_pkg::*;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {int unsigned FFT_SIZE;} nnq_cdc_cfg_t;

  localparam nnq_cdc_cfg_t NNQ_CDC_CFG_DEFAULT = '{FFT_SIZE: 256};

  localparam nnq_cdc_cfg_t NNQ_CDC_CFG_REDUCED = '{FFT_SIZE: 32};

  // Derived sizes
  function automatic int unsigned cdc_half(nnq_cdc_cfg_t cfg);
    return cfg.FFT_SIZE / 2;
  endfunction

  function automatic int unsigned cdc_overlap(nnq_cdc_cfg_t cfg);
    return cfg.FFT_SIZE / 4;
  endfunction

  function automatic int unsigned cdc_samples(nnq_cdc_cfg_t cfg);
    return 3 * cfg.FFT_SIZE / 8;
  endfunction

  // Stages of the half-size transforms
  function automatic int unsigned cdc_stages(nnq_cdc_cfg_t cfg);
    return $clog2(cfg.FFT_SIZE) - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Identification
  // ---------------------------------------------------------------------------

  localparam logic [31:0] NNQ_CDC_BLOCK_ID = 32'h4E4E_CD01;

  // ---------------------------------------------------------------------------
  // Widths and scalings
  // ---------------------------------------------------------------------------

  localparam int unsigned NNQ_CDC_LANES = 4;
  localparam int unsigned NNQ_CDC_POLS = 2;

  localparam int unsigned NNQ_CDC_SMP_W = 8;
  localparam int unsigned NNQ_CDC_IN_SHIFT = 7;
  localparam int unsigned NNQ_CDC_OUT_SHIFT = 7;
  localparam int unsigned NNQ_CDC_SPEC_W = 16;

  localparam int unsigned NNQ_CDC_TW_W = 16;
  localparam int unsigned NNQ_CDC_TW_FRAC = 14;
  localparam int unsigned NNQ_CDC_FWD_SHIFT = NNQ_CDC_TW_FRAC + 1;

  localparam int unsigned NNQ_CDC_COEF_W = 12;
  localparam int unsigned NNQ_CDC_COEF_FRAC = 10;
  localparam int unsigned NNQ_CDC_GAIN_W = 11;
  localparam int unsigned NNQ_CDC_GAIN_ONE = 1 << NNQ_CDC_COEF_FRAC;

  localparam int unsigned NNQ_CDC_BETA_W = 20;
  localparam int unsigned NNQ_CDC_PHASE_W = 24;
  localparam int unsigned NNQ_CDC_TABLE_W = 10;
  localparam int unsigned NNQ_CDC_DELAY_TERM = NNQ_CDC_PHASE_W - 3;

  localparam int unsigned NNQ_CDC_STAMP_W = 8;

  localparam int unsigned NNQ_CDC_MON_SLOTS = 8;
  localparam int unsigned NNQ_CDC_MON_SELS = 2 * NNQ_CDC_MON_SLOTS;
  localparam int unsigned NNQ_CDC_MON_SUM_SHIFT = 10;
  localparam int unsigned NNQ_CDC_MON_SUM_W = 20;
  localparam int unsigned NNQ_CDC_MON_ACC_W = 48;
  localparam int unsigned NNQ_CDC_MON_T_W = 4;
  localparam int unsigned NNQ_CDC_MON_T_RESET = 11;
  localparam int unsigned NNQ_CDC_MON_COUNT_W = 16;
  localparam int unsigned NNQ_CDC_PAIR_W = 6;

  localparam int unsigned NNQ_CDC_SATCNT_W = 32;

  // ---------------------------------------------------------------------------
  // Timing, in clock cycles
  // ---------------------------------------------------------------------------

  // Engine: the coefficient of bin k is written at the end of cycle
  // commit + NNQ_CDC_ENG_DELAY + k
  localparam int unsigned NNQ_CDC_ENG_DELAY = 8;

  // Monitor result registers after the multiply cycle of a window's last block
  localparam int unsigned NNQ_CDC_LAT_MON = 12;

  // Saturation counts after the cycle in which the output beat is presented
  localparam int unsigned NNQ_CDC_LAT_SAT = 2;

  // Unit latencies, from the cycle in which a unit's input is present to the
  // cycle in which its output is present
  localparam int unsigned NNQ_CDC_LAT_FRM = 2;
  localparam int unsigned NNQ_CDC_LAT_SPLIT = 2;
  localparam int unsigned NNQ_CDC_LAT_MUL = 4;
  localparam int unsigned NNQ_CDC_LAT_CMB = 3;
  localparam int unsigned NNQ_CDC_LAT_OUT = 1;

  // Half-size transform: two register stages for a stage with a general
  // twiddle, one for each of the two stages whose twiddles are 1 and -j
  function automatic int unsigned cdc_lat_fft(nnq_cdc_cfg_t cfg);
    return 2 * cdc_stages(cfg) - 2;
  endfunction

  // Cycle in which the multiply takes the even half of a block, counted from
  // the cycle in which the block's second input beat is presented
  function automatic int unsigned cdc_lat_mul_point(nnq_cdc_cfg_t cfg);
    return NNQ_CDC_LAT_FRM + NNQ_CDC_LAT_SPLIT + cdc_lat_fft(cfg);
  endfunction

  // Cycle in which the block's first output beat is presented, on the same count
  function automatic int unsigned cdc_lat_total(nnq_cdc_cfg_t cfg);
    return cdc_lat_mul_point(cfg) + NNQ_CDC_LAT_MUL + cdc_lat_fft(cfg) + NNQ_CDC_LAT_CMB +
        NNQ_CDC_LAT_OUT;
  endfunction

  // ---------------------------------------------------------------------------
  // Samples, spectra and coefficients
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    NNQ_CDC_LANE_XI = 2'd0,
    NNQ_CDC_LANE_XQ = 2'd1,
    NNQ_CDC_LANE_YI = 2'd2,
    NNQ_CDC_LANE_YQ = 2'd3
  } nnq_cdc_lane_e;

  typedef enum logic {
    NNQ_CDC_POL_X = 1'b0,
    NNQ_CDC_POL_Y = 1'b1
  } nnq_cdc_pol_e;

  typedef struct packed {
    logic signed [NNQ_CDC_SMP_W-1:0] re;
    logic signed [NNQ_CDC_SMP_W-1:0] im;
  } nnq_cdc_smp_t;

  typedef struct packed {
    logic signed [NNQ_CDC_SPEC_W-1:0] re;
    logic signed [NNQ_CDC_SPEC_W-1:0] im;
  } nnq_cdc_spec_t;

  typedef struct packed {
    logic signed [NNQ_CDC_COEF_W-1:0] re;
    logic signed [NNQ_CDC_COEF_W-1:0] im;
  } nnq_cdc_coef_t;

  typedef struct packed {
    logic signed [NNQ_CDC_TW_W-1:0] re;
    logic signed [NNQ_CDC_TW_W-1:0] im;
  } nnq_cdc_tw_t;

  // ---------------------------------------------------------------------------
  // Half-block tag
  // ---------------------------------------------------------------------------

  // odd: half-block B before the split, the odd bins after it. The stamp is
  // the swap count of the coefficient set, written at the multiply.
  typedef struct packed {
    logic                       valid;
    logic                       odd;
    logic [NNQ_CDC_STAMP_W-1:0] stamp;
  } nnq_cdc_tag_t;

  // ---------------------------------------------------------------------------
  // Coefficient bank control
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    NNQ_CDC_SRC_RESET    = 2'd0,
    NNQ_CDC_SRC_ENGINE   = 2'd1,
    NNQ_CDC_SRC_SOFTWARE = 2'd2
  } nnq_cdc_src_e;

  // Commit of the dispersion settings to the engine
  typedef struct packed {
    logic                             start;
    logic signed [NNQ_CDC_BETA_W-1:0] beta;
    logic [NNQ_CDC_GAIN_W-1:0]        gain;
  } nnq_cdc_commit_t;

  // Monitor settings: selects 0 to 7 take the even half, 8 to 15 the odd half
  typedef struct packed {
    logic                      enable;
    logic [NNQ_CDC_PAIR_W-1:0] pair;
  } nnq_cdc_mon_sel_t;

  typedef struct packed {
    logic                                    enable;
    logic [NNQ_CDC_MON_T_W-1:0]              log2_blocks;
    nnq_cdc_mon_sel_t [NNQ_CDC_MON_SELS-1:0] sel;
  } nnq_cdc_mon_cfg_t;

  typedef struct packed {
    logic [NNQ_CDC_MON_COUNT_W-1:0]                    count;
    logic [NNQ_CDC_STAMP_W-1:0]                        stamp;
    logic [NNQ_CDC_POLS-1:0][NNQ_CDC_MON_ACC_W-1:0]    power;
  } nnq_cdc_mon_res_t;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  localparam int unsigned NNQ_CDC_IRQ_W = 4;

  typedef enum int unsigned {
    NNQ_CDC_IRQ_ENGINE  = 0,
    NNQ_CDC_IRQ_SWAP    = 1,
    NNQ_CDC_IRQ_MONITOR = 2,
    NNQ_CDC_IRQ_SAT     = 3
  } nnq_cdc_irq_e;

  // ---------------------------------------------------------------------------
  // Twiddles and table lookups
  // ---------------------------------------------------------------------------

  typedef logic signed [NNQ_CDC_QSIN_W:0] nnq_cdc_trig_t;

  // round(2^14 sin(2 pi p / 2^10)) from the first quadrant
  function automatic nnq_cdc_trig_t cdc_sin(logic [NNQ_CDC_TABLE_W-1:0] p);
    logic [NNQ_CDC_TABLE_W-3:0] offset;
    logic [NNQ_CDC_TABLE_W-2:0] index;
    offset = p[NNQ_CDC_TABLE_W-3:0];
    if (p[NNQ_CDC_TABLE_W-2]) begin
      index = (NNQ_CDC_TABLE_W - 1)'(NNQ_CDC_QSIN_LAST) - (NNQ_CDC_TABLE_W - 1)'(offset);
    end else begin
      index = (NNQ_CDC_TABLE_W - 1)'(offset);
    end
    if (p[NNQ_CDC_TABLE_W-1]) begin
      return -nnq_cdc_trig_t'({1'b0, NNQ_CDC_QSIN[index]});
    end
    return nnq_cdc_trig_t'({1'b0, NNQ_CDC_QSIN[index]});
  endfunction

  function automatic nnq_cdc_trig_t cdc_cos(logic [NNQ_CDC_TABLE_W-1:0] p);
    return cdc_sin(p + NNQ_CDC_TABLE_W'(NNQ_CDC_QSIN_LAST));
  endfunction

  // T_N(p) = round(2^14 exp(-j 2 pi p / N)), for N up to 2^10
  function automatic nnq_cdc_tw_t cdc_twiddle(int unsigned fft_size, int unsigned p);
    logic [NNQ_CDC_TABLE_W-1:0] phase;
    nnq_cdc_tw_t                tw;
    phase = NNQ_CDC_TABLE_W'(p * ((1 << NNQ_CDC_TABLE_W) / fft_size));
    tw.re = NNQ_CDC_TW_W'(cdc_cos(phase));
    tw.im = NNQ_CDC_TW_W'(-cdc_sin(phase));
    return tw;
  endfunction

  // Engine output for one table phase: rnd(G cos, 14) + j rnd(G sin, 14)
  function automatic nnq_cdc_coef_t cdc_coef(logic [NNQ_CDC_GAIN_W-1:0] gain,
                                             logic [NNQ_CDC_TABLE_W-1:0] p);
    localparam int unsigned ProdW = NNQ_CDC_GAIN_W + NNQ_CDC_QSIN_W + 2;
    logic signed [ProdW-1:0] re;
    logic signed [ProdW-1:0] im;
    nnq_cdc_coef_t           coef;
    re = ProdW'($signed({1'b0, gain})) * ProdW'(cdc_cos(p)) + ProdW'(1 << (NNQ_CDC_TW_FRAC - 1));
    im = ProdW'($signed({1'b0, gain})) * ProdW'(cdc_sin(p)) + ProdW'(1 << (NNQ_CDC_TW_FRAC - 1));
    coef.re = NNQ_CDC_COEF_W'(re >>> NNQ_CDC_TW_FRAC);
    coef.im = NNQ_CDC_COEF_W'(im >>> NNQ_CDC_TW_FRAC);
    return coef;
  endfunction

  // Coefficient of bin k (0 to N-1) after reset: beta 0, gain 1.0, so the
  // table phase is -128 k_s modulo 2^10
  // verilator lint_off UNUSEDSIGNAL
  // N is a multiple of 8, so -128 k_s and -128 k agree modulo 2^10 and the
  // size drops out
  function automatic nnq_cdc_coef_t cdc_reset_coef(int unsigned fft_size, int unsigned k);
    // verilator lint_on UNUSEDSIGNAL
    logic [NNQ_CDC_TABLE_W-1:0] phase;
    phase = NNQ_CDC_TABLE_W'(0) - NNQ_CDC_TABLE_W'(k * (1 << (NNQ_CDC_TABLE_W - 3)));
    return cdc_coef(NNQ_CDC_GAIN_W'(NNQ_CDC_GAIN_ONE), phase);
  endfunction

  // ---------------------------------------------------------------------------
  // Register map (byte offsets)
  // ---------------------------------------------------------------------------

  localparam int unsigned NNQ_CDC_APB_AW = 12;

  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_ID = 12'h000;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_BUILD = 12'h004;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_CMD = 12'h008;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_STATUS = 12'h00C;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_BETA = 12'h010;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_GAIN = 12'h014;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_STG_ADDR = 12'h020;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_STG_DATA = 12'h024;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_ACT_ADDR = 12'h028;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_ACT_DATA = 12'h02C;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_MON_CTRL = 12'h030;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_MON_STATUS = 12'h034;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_MON_X_LO = 12'h038;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_MON_X_HI = 12'h03C;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_MON_Y_LO = 12'h040;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_MON_Y_HI = 12'h044;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_SAT_X = 12'h048;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_SAT_Y = 12'h04C;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_IRQ_STATUS = 12'h050;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_IRQ_ENABLE = 12'h054;
  localparam logic [NNQ_CDC_APB_AW-1:0] NNQ_CDC_REG_MON_SEL = 12'h080;

endpackage
