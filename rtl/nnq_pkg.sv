// =============================================================================
// nnq_pkg.sv : build configuration, widths and shared types
// =============================================================================

package nnq_pkg;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned SYMS_PER_CLK;
    int unsigned NUM_TAPS;
    int unsigned GRAD_SYMS;
    int unsigned SUBBLOCK;
    bit          EN_16QAM;
    bit          EN_PRBS;
  } nnq_cfg_t;

  localparam nnq_cfg_t NNQ_CFG_DEFAULT = '{
      SYMS_PER_CLK: 48,
      NUM_TAPS: 15,
      GRAD_SYMS: 8,
      SUBBLOCK: 8,
      EN_16QAM: 1'b1,
      EN_PRBS: 1'b1
  };

  localparam nnq_cfg_t NNQ_CFG_LAYOUT = '{
      SYMS_PER_CLK: 4,
      NUM_TAPS: 15,
      GRAD_SYMS: 4,
      SUBBLOCK: 4,
      EN_16QAM: 1'b1,
      EN_PRBS: 1'b1
  };

  localparam nnq_cfg_t NNQ_CFG_NO16QAM = '{
      SYMS_PER_CLK: 48,
      NUM_TAPS: 15,
      GRAD_SYMS: 8,
      SUBBLOCK: 8,
      EN_16QAM: 1'b0,
      EN_PRBS: 1'b1
  };

  localparam nnq_cfg_t NNQ_CFG_NOPRBS = '{
      SYMS_PER_CLK: 48,
      NUM_TAPS: 15,
      GRAD_SYMS: 8,
      SUBBLOCK: 8,
      EN_16QAM: 1'b1,
      EN_PRBS: 1'b0
  };

  // ---------------------------------------------------------------------------
  // Identification
  // ---------------------------------------------------------------------------

  localparam logic [31:0] NNQ_BLOCK_ID = 32'h4E4E_5101;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned NNQ_ADC_W = 8;
  localparam int unsigned NNQ_BFI_W = 8;
  localparam int unsigned NNQ_TAP_W = 10;
  localparam int unsigned NNQ_ACC_W = 20;
  localparam int unsigned NNQ_ACC_FRAC_W = NNQ_ACC_W - NNQ_TAP_W;
  localparam int unsigned NNQ_Y_W = 10;
  localparam int unsigned NNQ_E_W = 12;
  localparam int unsigned NNQ_SOFT_W = 8;
  localparam int unsigned NNQ_BITS_W = 4;
  localparam int unsigned NNQ_TED_W = 16;
  localparam int unsigned NNQ_PH_W = 16;
  localparam int unsigned NNQ_POS_W = 6;
  localparam int unsigned NNQ_GRAD_MAX = 8;
  localparam int unsigned NNQ_R2_W = 20;
  localparam int unsigned NNQ_ERRPOW_W = 28;
  localparam int unsigned NNQ_SKEW_W = 13;
  localparam int unsigned NNQ_SKEW_INT_W = 5;
  localparam int unsigned NNQ_SKEW_FRC_W = 8;
  localparam int unsigned NNQ_COEF_W = 12;
  localparam int unsigned NNQ_GAIN_W = 12;
  localparam int unsigned NNQ_SHIFT_W = 5;

  localparam int unsigned NNQ_LANES = 4;
  localparam int unsigned NNQ_POLS = 2;
  localparam int unsigned NNQ_FILTERS = 4;
  localparam int unsigned NNQ_NUM_TAPS = 15;
  localparam int unsigned NNQ_CENTER_TAP = 7;
  localparam int unsigned NNQ_FD_TAPS = 5;

  // Sample histories, in samples
  localparam int unsigned NNQ_HIST_BF = NNQ_NUM_TAPS - 1;
  localparam int unsigned NNQ_HIST_ING = (1 << NNQ_SKEW_INT_W) - 1 + NNQ_FD_TAPS - 1;

  // Fixed scalings
  localparam int unsigned NNQ_Y_SHIFT = 7;
  localparam int unsigned NNQ_E_SHIFT = 10;
  localparam int unsigned NNQ_TAP_ONE = 256;

  // ---------------------------------------------------------------------------
  // Pipeline latencies, in clocks
  // ---------------------------------------------------------------------------

  localparam int unsigned NNQ_LAT_ING = 8;
  localparam int unsigned NNQ_LAT_BF = 6;
  localparam int unsigned NNQ_LAT_CR = 36;
  localparam int unsigned NNQ_LAT_DEC = 3;
  localparam int unsigned NNQ_LAT_TOTAL = NNQ_LAT_ING + NNQ_LAT_BF + NNQ_LAT_CR + NNQ_LAT_DEC;

  localparam int unsigned NNQ_D_UPD = 16;
  localparam int unsigned NNQ_K_SNAP = 1;
  localparam int unsigned NNQ_K_LOAD = 2;
  localparam int unsigned NNQ_L_DC = 4;
  localparam int unsigned NNQ_L_AGC = 6;
  localparam int unsigned NNQ_N_SKEW = 128;
  localparam int unsigned NNQ_L_FREQ = 32;

  // FREQ_SHIFT reset of a build, the s for which 2^s P lies nearest 12,288
  // symbols on a log scale (4^s P^2 <= 2 * 12288^2)
  function automatic int unsigned nnq_freq_shift_reset(int unsigned p);
    longint span;
    int unsigned shift;
    span  = 48 * 256;
    shift = 0;
    for (int unsigned s = 1; s < 16; s++) begin
      if ((longint'(1) << (2 * s)) * p * p <= 2 * span * span) begin
        shift = s;
      end
    end
    return shift;
  endfunction

  // 16QAM decision or error power of one beat and polarization, over 2P
  // components with levels of QAM_SCALE (8 bits) doubled
  function automatic int unsigned nnq_qam_power_w(int unsigned p);
    return 2 * (8 + 2) + $clog2(2 * p + 1);
  endfunction

  // Gain of the frequency term, 16 at FREQ_SHIFT reset 8, so that the
  // accumulator keeps the same headroom in every build
  function automatic int unsigned nnq_freq_gain(int unsigned p);
    return nnq_freq_shift_reset(p) - 4;
  endfunction
  localparam int unsigned NNQ_CORDIC_IT = 14;
  localparam int unsigned NNQ_LAT_ERR = 4;
  localparam int unsigned NNQ_LAT_ERRPOW = 6;
  localparam int unsigned NNQ_SUP_DECIDE = 64;
  localparam int unsigned NNQ_SUP_SEEN = 20;
  localparam int unsigned NNQ_SUP_QAM_SEEN = 56;
  localparam int unsigned NNQ_SUP_CNT_W = 16;

  // ---------------------------------------------------------------------------
  // Two-part window sums
  // ---------------------------------------------------------------------------

  localparam int unsigned NNQ_SPLIT_SUM_W = 64;

  typedef logic [NNQ_SPLIT_SUM_W-1:0] nnq_split_word_t;

  typedef struct packed {
    logic            carry;
    nnq_split_word_t sum;
  } nnq_split_sum_t;

  // A window sum wider than one add stage is kept as {high, low} split at bit
  // split_w, and the carry out of the low part is added to the high part with
  // the next beat, so the sum reads sum plus carry at bit split_w. The caller
  // takes its own width of the result. split_w is a constant at every call,
  // so the masks and shifts reduce to wiring.
  function automatic nnq_split_sum_t nnq_split_add(nnq_split_word_t sum, logic carry,
                                                   nnq_split_word_t beat, int unsigned split_w);
    nnq_split_word_t low_mask;
    nnq_split_word_t low;
    nnq_split_word_t high;
    low_mask = (nnq_split_word_t'(1) << split_w) - 1'b1;
    low      = (sum & low_mask) + (beat & low_mask);
    high     = (sum >> split_w) + (beat >> split_w) + nnq_split_word_t'(carry);
    return '{carry: low[split_w], sum: (high << split_w) | (low & low_mask)};
  endfunction

  // ---------------------------------------------------------------------------
  // Block tag
  // ---------------------------------------------------------------------------

  typedef enum logic {
    NNQ_FMT_QPSK  = 1'b0,
    NNQ_FMT_16QAM = 1'b1
  } nnq_fmt_e;

  typedef enum logic [1:0] {
    NNQ_SLIP_NONE   = 2'd0,
    NNQ_SLIP_SKIP   = 2'd1,
    NNQ_SLIP_REPEAT = 2'd2
  } nnq_slip_e;

  typedef logic [NNQ_GRAD_MAX-1:0][NNQ_POS_W-1:0] nnq_grad_pos_t;

  // hold: the beat adapts no loop, los: loss of signal after the beat's own count
  typedef struct packed {
    logic          valid;
    logic          first;
    nnq_fmt_e      fmt;
    logic          phase;
    nnq_slip_e     slip;
    logic          hold;
    logic          los;
    nnq_grad_pos_t grad_pos;
  } nnq_tag_t;

  // ---------------------------------------------------------------------------
  // Lanes and complex samples
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    NNQ_LANE_XI = 2'd0,
    NNQ_LANE_XQ = 2'd1,
    NNQ_LANE_YI = 2'd2,
    NNQ_LANE_YQ = 2'd3
  } nnq_lane_e;

  typedef enum logic {
    NNQ_POL_X = 1'b0,
    NNQ_POL_Y = 1'b1
  } nnq_pol_e;

  typedef struct packed {
    logic signed [NNQ_Y_W-1:0] re;
    logic signed [NNQ_Y_W-1:0] im;
  } nnq_y_t;

  typedef struct packed {
    logic signed [NNQ_E_W-1:0] re;
    logic signed [NNQ_E_W-1:0] im;
  } nnq_e_t;

  typedef struct packed {
    logic signed [NNQ_SOFT_W-1:0] re;
    logic signed [NNQ_SOFT_W-1:0] im;
  } nnq_soft_t;

  // ---------------------------------------------------------------------------
  // Taps
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic signed [NNQ_TAP_W-1:0] re;
    logic signed [NNQ_TAP_W-1:0] im;
  } nnq_tap_t;

  // Filter order: wxx, wxy, wyx, wyy
  typedef enum logic [1:0] {
    NNQ_W_XX = 2'd0,
    NNQ_W_XY = 2'd1,
    NNQ_W_YX = 2'd2,
    NNQ_W_YY = 2'd3
  } nnq_filter_e;

  typedef nnq_tap_t [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0] nnq_tap_bank_t;

  typedef struct packed {
    nnq_tap_bank_t taps;
    logic          phase;
  } nnq_tap_set_t;

  // ---------------------------------------------------------------------------
  // Supervisor state, as seen by the other units
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    NNQ_SUP_ACQUIRE  = 3'd0,
    NNQ_SUP_TRACK    = 3'd1,
    NNQ_SUP_REBUILD  = 3'd2,
    NNQ_SUP_RECENTER = 3'd3,
    NNQ_SUP_RESTART  = 3'd4
  } nnq_sup_state_e;

  // Tap set to the butterfly
  typedef struct packed {
    nnq_tap_set_t set;
    nnq_slip_e    slip;
  } nnq_tap_dist_t;

  // Recovery actions, taken in the cycle they are seen
  localparam int unsigned NNQ_REV_W = 5;

  typedef struct packed {
    logic                 restart;
    logic                 rebuild;
    logic [NNQ_REV_W-1:0] rebuild_r;
    logic                 recenter;
    logic                 recenter_up;
  } nnq_sup_act_t;

  // ---------------------------------------------------------------------------
  // Run-time configuration (active set, from the register file)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    // control
    nnq_fmt_e                             fmt;
    logic                                 freeze;
    logic                                 cr_bypass;
    logic                                 leak_en;
    logic                                 dc_en;
    logic                                 agc_en;
    logic                                 freq_en;
    // ingest
    logic [NNQ_SHIFT_W-1:0]               dc_shift;
    logic [NNQ_SHIFT_W-1:0]               agc_shift;
    logic [NNQ_GAIN_W-1:0]                agc_gain;
    logic [15:0]                          agc_target;
    logic [15:0]                          los_floor;
    logic [15:0]                          los_count;
    logic [NNQ_LANES-1:0][NNQ_SKEW_W-1:0] skew;
    // adaptation
    logic [NNQ_SHIFT_W-1:0]               step_acq;
    logic [NNQ_SHIFT_W-1:0]               step_trk;
    logic [NNQ_SHIFT_W-1:0]               leak_shift;
    logic [NNQ_R2_W-1:0]                  r2_qpsk;
    logic [NNQ_R2_W-1:0]                  r2_16qam;
    logic [NNQ_R2_W-1:0]                  rde_r1;
    logic [NNQ_R2_W-1:0]                  rde_r2;
    logic [NNQ_R2_W-1:0]                  rde_r3;
    logic [NNQ_R2_W-1:0]                  rde_th12;
    logic [NNQ_R2_W-1:0]                  rde_th23;
    nnq_grad_pos_t                        grad_pos;
    // carrier recovery
    logic [3:0]                           freq_shift;
    logic [7:0]                           qam_scale;
    // supervisor
    logic [3:0]                           win_log2;
    logic                                 auto_en;
    logic [3:0]                           lock_count;
    logic [15:0]                          acq_timeout;
    logic [31:0]                          lock_th;
    logic [31:0]                          unlock_th;
    logic [7:0]                           t_corr;
    logic [7:0]                           t_det;
    logic [7:0]                           t_walk;
    logic [27:0]                          norm_max;
    logic [27:0]                          norm_min;
    logic [31:0]                          pwr_min;
    logic [7:0]                           disp_good_qpsk;
    logic [7:0]                           disp_keep_qpsk;
    logic [7:0]                           disp_good_16qam;
    logic [7:0]                           disp_keep_16qam;
    logic [7:0]                           dec_good;
    logic [7:0]                           dec_keep;
    // monitors and timing loop
    logic [3:0]                           snr_log2;
    logic                                 ted_en;
    logic [NNQ_SHIFT_W-1:0]               kp_shift;
    logic [NNQ_SHIFT_W-1:0]               ki_shift;
    logic [1:0]                           prbs_poly;
    logic                                 prbs_inv;
  } nnq_rcfg_t;

  // ---------------------------------------------------------------------------
  // APB4
  // ---------------------------------------------------------------------------

  localparam int unsigned NNQ_APB_AW = 12;
  localparam int unsigned NNQ_APB_DW = 32;

  typedef struct packed {
    logic [NNQ_APB_AW-1:0]   paddr;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [NNQ_APB_DW-1:0]   pwdata;
    logic [NNQ_APB_DW/8-1:0] pstrb;
    logic [2:0]              pprot;
  } nnq_apb_req_t;

  typedef struct packed {
    logic [NNQ_APB_DW-1:0] prdata;
    logic                  pready;
    logic                  pslverr;
  } nnq_apb_rsp_t;

  // ---------------------------------------------------------------------------
  // Interrupt and event bits
  // ---------------------------------------------------------------------------

  localparam int unsigned NNQ_EVT_W = 9;

  typedef enum int unsigned {
    NNQ_EVT_LOCK_GAINED = 0,
    NNQ_EVT_LOCK_LOST   = 1,
    NNQ_EVT_REBUILD     = 2,
    NNQ_EVT_RECENTER    = 3,
    NNQ_EVT_RESTART_DIV = 4,
    NNQ_EVT_RESTART_TMO = 5,
    NNQ_EVT_RESTART_SW  = 6,
    NNQ_EVT_PRBS_ERR    = 7,
    NNQ_EVT_LOS         = 8
  } nnq_evt_e;

endpackage
