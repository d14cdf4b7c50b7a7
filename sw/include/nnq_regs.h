/* =============================================================================
 * nnq_regs.h : Nnewi-EQ register offsets, fields and reset values
 * ============================================================================= */

#ifndef NNQ_REGS_H
#define NNQ_REGS_H

/* -----------------------------------------------------------------------------
 * Identification and build
 * ----------------------------------------------------------------------------- */

#define NNQ_ID_OFFSET                    0x000u
#define NNQ_ID_VALUE                     0x4E4E5101u

#define NNQ_BUILD_OFFSET                 0x004u
#define NNQ_BUILD_P_SHIFT                0u
#define NNQ_BUILD_P_MASK                 0x000000FFu
#define NNQ_BUILD_G_SHIFT                8u
#define NNQ_BUILD_G_MASK                 0x00000F00u
#define NNQ_BUILD_B_SHIFT                12u
#define NNQ_BUILD_B_MASK                 0x0000F000u
#define NNQ_BUILD_EN_16QAM_SHIFT         16u
#define NNQ_BUILD_EN_16QAM_MASK          0x00010000u
#define NNQ_BUILD_EN_PRBS_SHIFT          17u
#define NNQ_BUILD_EN_PRBS_MASK           0x00020000u
#define NNQ_BUILD_TAPS_SHIFT             20u
#define NNQ_BUILD_TAPS_MASK              0x00F00000u

/* -----------------------------------------------------------------------------
 * Command and status
 * ----------------------------------------------------------------------------- */

#define NNQ_CMD_OFFSET                   0x008u
#define NNQ_CMD_COMMIT_SHIFT             0u
#define NNQ_CMD_COMMIT_MASK              0x00000001u
#define NNQ_CMD_SNAPSHOT_SHIFT           1u
#define NNQ_CMD_SNAPSHOT_MASK            0x00000002u
#define NNQ_CMD_TAP_LOAD_SHIFT           2u
#define NNQ_CMD_TAP_LOAD_MASK            0x00000004u
#define NNQ_CMD_RESTART_SHIFT            3u
#define NNQ_CMD_RESTART_MASK             0x00000008u

#define NNQ_STATUS_OFFSET                0x00Cu
#define NNQ_STATUS_COMMIT_PENDING_SHIFT  0u
#define NNQ_STATUS_COMMIT_PENDING_MASK   0x00000001u
#define NNQ_STATUS_LOCK_SHIFT            1u
#define NNQ_STATUS_LOCK_MASK             0x00000002u
#define NNQ_STATUS_LOS_SHIFT             2u
#define NNQ_STATUS_LOS_MASK              0x00000004u
#define NNQ_STATUS_SUP_STATE_SHIFT       4u
#define NNQ_STATUS_SUP_STATE_MASK        0x00000070u

/* Supervisor state codes of STATUS */
#define NNQ_SUP_STATE_ACQUIRE            0u
#define NNQ_SUP_STATE_TRACK              1u
#define NNQ_SUP_STATE_REBUILD            2u
#define NNQ_SUP_STATE_RECENTER           3u
#define NNQ_SUP_STATE_RESTART            4u

/* -----------------------------------------------------------------------------
 * Interrupts
 * ----------------------------------------------------------------------------- */

/* The event bits are the same in IRQ_STATUS, IRQ_ENABLE and IRQ_RAW */
#define NNQ_IRQ_STATUS_OFFSET            0x010u
#define NNQ_IRQ_ENABLE_OFFSET            0x014u
#define NNQ_IRQ_RAW_OFFSET               0x018u
#define NNQ_IRQ_ENABLE_RESET             0x00000000u
#define NNQ_IRQ_EVENTS_MASK              0x000001FFu

#define NNQ_IRQ_LOCK_GAINED              0x00000001u
#define NNQ_IRQ_LOCK_LOST                0x00000002u
#define NNQ_IRQ_REBUILD                  0x00000004u
#define NNQ_IRQ_RECENTER                 0x00000008u
#define NNQ_IRQ_RESTART_DIV              0x00000010u
#define NNQ_IRQ_RESTART_TMO              0x00000020u
#define NNQ_IRQ_RESTART_SW               0x00000040u
#define NNQ_IRQ_PRBS_ERR                 0x00000080u
#define NNQ_IRQ_LOS                      0x00000100u

/* -----------------------------------------------------------------------------
 * Shadowed configuration
 * ----------------------------------------------------------------------------- */

#define NNQ_CTRL_OFFSET                  0x040u
#define NNQ_CTRL_RESET                   0x00000070u
#define NNQ_CTRL_FMT_SHIFT               0u
#define NNQ_CTRL_FMT_MASK                0x00000001u
#define NNQ_CTRL_FREEZE_SHIFT            1u
#define NNQ_CTRL_FREEZE_MASK             0x00000002u
#define NNQ_CTRL_CR_BYPASS_SHIFT         2u
#define NNQ_CTRL_CR_BYPASS_MASK          0x00000004u
#define NNQ_CTRL_LEAK_EN_SHIFT           3u
#define NNQ_CTRL_LEAK_EN_MASK            0x00000008u
#define NNQ_CTRL_DC_EN_SHIFT             4u
#define NNQ_CTRL_DC_EN_MASK              0x00000010u
#define NNQ_CTRL_AGC_EN_SHIFT            5u
#define NNQ_CTRL_AGC_EN_MASK             0x00000020u
#define NNQ_CTRL_FREQ_EN_SHIFT           6u
#define NNQ_CTRL_FREQ_EN_MASK            0x00000040u

#define NNQ_INGEST_OFFSET                0x044u
#define NNQ_INGEST_RESET                 0x0100090Cu
#define NNQ_INGEST_DC_SHIFT_SHIFT        0u
#define NNQ_INGEST_DC_SHIFT_MASK         0x0000001Fu
#define NNQ_INGEST_AGC_SHIFT_SHIFT       8u
#define NNQ_INGEST_AGC_SHIFT_MASK        0x00001F00u
#define NNQ_INGEST_AGC_GAIN_SHIFT        16u
#define NNQ_INGEST_AGC_GAIN_MASK         0x0FFF0000u

#define NNQ_AGC_TARGET_OFFSET            0x048u
#define NNQ_AGC_TARGET_RESET             0x00000400u
#define NNQ_AGC_TARGET_VALUE_SHIFT       0u
#define NNQ_AGC_TARGET_VALUE_MASK        0x0000FFFFu

/* Loss of signal: beat variance floor per sample, and the run of beats that sets or clears it */
#define NNQ_LOS_CTRL_OFFSET              0x04Cu
#define NNQ_LOS_CTRL_RESET               0x00100001u
#define NNQ_LOS_CTRL_LOS_FLOOR_SHIFT     0u
#define NNQ_LOS_CTRL_LOS_FLOOR_MASK      0x0000FFFFu
#define NNQ_LOS_CTRL_LOS_COUNT_SHIFT     16u
#define NNQ_LOS_CTRL_LOS_COUNT_MASK      0xFFFF0000u

/* The four lanes share one layout */
#define NNQ_SKEW_XI_OFFSET               0x050u
#define NNQ_SKEW_XQ_OFFSET               0x054u
#define NNQ_SKEW_YI_OFFSET               0x058u
#define NNQ_SKEW_YQ_OFFSET               0x05Cu
#define NNQ_SKEW_RESET                   0x00000000u
#define NNQ_SKEW_FRAC_SHIFT              0u
#define NNQ_SKEW_FRAC_MASK               0x000000FFu
#define NNQ_SKEW_INT_SHIFT               8u
#define NNQ_SKEW_INT_MASK                0x00001F00u

#define NNQ_STEP_OFFSET                  0x060u
#define NNQ_STEP_RESET                   0x00100B06u
#define NNQ_STEP_STEP_ACQ_SHIFT          0u
#define NNQ_STEP_STEP_ACQ_MASK           0x0000001Fu
#define NNQ_STEP_STEP_TRK_SHIFT          8u
#define NNQ_STEP_STEP_TRK_MASK           0x00001F00u
#define NNQ_STEP_LEAK_SHIFT_SHIFT        16u
#define NNQ_STEP_LEAK_SHIFT_MASK         0x001F0000u

/* Radii and thresholds are 20-bit values in bits 19:0 */
#define NNQ_R2_QPSK_OFFSET               0x064u
#define NNQ_R2_QPSK_RESET                0x00002000u
#define NNQ_R2_16QAM_OFFSET              0x068u
#define NNQ_R2_16QAM_RESET               0x00002A3Du
#define NNQ_RDE_R1_OFFSET                0x06Cu
#define NNQ_RDE_R1_RESET                 0x00000666u
#define NNQ_RDE_R2_OFFSET                0x070u
#define NNQ_RDE_R2_RESET                 0x00002000u
#define NNQ_RDE_R3_OFFSET                0x074u
#define NNQ_RDE_R3_RESET                 0x0000399Au
#define NNQ_RDE_TH12_OFFSET              0x078u
#define NNQ_RDE_TH12_RESET               0x00001333u
#define NNQ_RDE_TH23_OFFSET              0x07Cu
#define NNQ_RDE_TH23_RESET               0x00002CCDu
#define NNQ_RADIUS_VALUE_SHIFT           0u
#define NNQ_RADIUS_VALUE_MASK            0x000FFFFFu

/* Position j sits in GRAD_POS0 for j < 4 and in GRAD_POS1 above */
#define NNQ_GRAD_POS0_OFFSET             0x080u
#define NNQ_GRAD_POS1_OFFSET             0x084u
#define NNQ_GRAD_POS_OFFSET(j)           (0x080u + 4u * ((j) / 4u))
#define NNQ_GRAD_POS_SHIFT(j)            (8u * ((j) % 4u))
#define NNQ_GRAD_POS_MASK(j)             (0x3Fu << NNQ_GRAD_POS_SHIFT(j))
#define NNQ_GRAD_POS_FIELD_MASK          0x3F3F3F3Fu

/* Reset position j of a build with p symbols and g gradient symbols per beat */
#define NNQ_GRAD_POS_RESET(j, p, g)      (((j) < (g)) * (j) * ((p) / (g)))

#define NNQ_CR_OFFSET                    0x088u
/* FREQ_SHIFT reset of a build with p symbols per beat (8 at 48, 12 at 4) */
#define NNQ_CR_FREQ_SHIFT_RESET(p)       (14u - ((p) > 1) - ((p) > 2) - ((p) > 4) - ((p) > 8) - ((p) > 16) - ((p) > 33))
#define NNQ_CR_RESET(p)                  (0x00003900u | NNQ_CR_FREQ_SHIFT_RESET(p))
#define NNQ_CR_FREQ_SHIFT_SHIFT          0u
#define NNQ_CR_FREQ_SHIFT_MASK           0x0000000Fu
#define NNQ_CR_QAM_SCALE_SHIFT           8u
#define NNQ_CR_QAM_SCALE_MASK            0x0000FF00u

/* -----------------------------------------------------------------------------
 * Supervisor configuration, shadowed
 * ----------------------------------------------------------------------------- */

/* WIN_LOG2 below 6 acts as 6, and LOCK_COUNT 0 acts as 1 */
#define NNQ_SUP_CTRL_OFFSET              0x0A0u
#define NNQ_SUP_CTRL_RESET               0x00400317u
#define NNQ_SUP_CTRL_WIN_LOG2_SHIFT      0u
#define NNQ_SUP_CTRL_WIN_LOG2_MASK       0x0000000Fu
#define NNQ_SUP_CTRL_AUTO_EN_SHIFT       4u
#define NNQ_SUP_CTRL_AUTO_EN_MASK        0x00000010u
#define NNQ_SUP_CTRL_LOCK_COUNT_SHIFT    8u
#define NNQ_SUP_CTRL_LOCK_COUNT_MASK     0x00000F00u
#define NNQ_SUP_CTRL_ACQ_TIMEOUT_SHIFT   16u
#define NNQ_SUP_CTRL_ACQ_TIMEOUT_MASK    0xFFFF0000u

#define NNQ_LOCK_TH_OFFSET               0x0A4u
#define NNQ_LOCK_TH_RESET                1200000u
#define NNQ_UNLOCK_TH_OFFSET             0x0A8u
#define NNQ_UNLOCK_TH_RESET              2000000u

#define NNQ_SUP_TH_OFFSET                0x0ACu
#define NNQ_SUP_TH_RESET                 0x000C1080u
#define NNQ_SUP_TH_T_CORR_SHIFT          0u
#define NNQ_SUP_TH_T_CORR_MASK           0x000000FFu
#define NNQ_SUP_TH_T_DET_SHIFT           8u
#define NNQ_SUP_TH_T_DET_MASK            0x0000FF00u
#define NNQ_SUP_TH_T_WALK_SHIFT          16u
#define NNQ_SUP_TH_T_WALK_MASK           0x00FF0000u

/* Tap norm limits are 28-bit values in bits 27:0 */
#define NNQ_NORM_MAX_OFFSET              0x0B0u
#define NNQ_NORM_MAX_RESET               524288u
#define NNQ_NORM_MIN_OFFSET              0x0B4u
#define NNQ_NORM_MIN_RESET               32768u
#define NNQ_NORM_VALUE_SHIFT             0u
#define NNQ_NORM_VALUE_MASK              0x0FFFFFFFu

#define NNQ_PWR_MIN_OFFSET               0x0B8u
#define NNQ_PWR_MIN_RESET                16384u

/* Dispersion limits of the lock test in 1/64, good to count a window, keep to hold lock */
#define NNQ_DISP_LIM_OFFSET              0x0BCu
#define NNQ_DISP_LIM_RESET               0x645E544Du
#define NNQ_DISP_LIM_GOOD_QPSK_SHIFT     0u
#define NNQ_DISP_LIM_GOOD_QPSK_MASK      0x000000FFu
#define NNQ_DISP_LIM_KEEP_QPSK_SHIFT     8u
#define NNQ_DISP_LIM_KEEP_QPSK_MASK      0x0000FF00u
#define NNQ_DISP_LIM_GOOD_16QAM_SHIFT    16u
#define NNQ_DISP_LIM_GOOD_16QAM_MASK     0x00FF0000u
#define NNQ_DISP_LIM_KEEP_16QAM_SHIFT    24u
#define NNQ_DISP_LIM_KEEP_16QAM_MASK     0xFF000000u

/* Decision error limits of 16QAM windows in 1/1024, good to count a window, keep to hold lock */
#define NNQ_DEC_LIM_OFFSET               0x0DCu
#define NNQ_DEC_LIM_RESET                0x00002820u
#define NNQ_DEC_LIM_DEC_GOOD_SHIFT       0u
#define NNQ_DEC_LIM_DEC_GOOD_MASK        0x000000FFu
#define NNQ_DEC_LIM_DEC_KEEP_SHIFT       8u
#define NNQ_DEC_LIM_DEC_KEEP_MASK        0x0000FF00u

/* -----------------------------------------------------------------------------
 * Event counters and supervisor error
 * ----------------------------------------------------------------------------- */

/* Any write clears the strobed bytes of a counter, and counters saturate */
#define NNQ_CNT_LOCK_OFFSET              0x0C0u
#define NNQ_CNT_UNLOCK_OFFSET            0x0C4u
#define NNQ_CNT_REBUILD_OFFSET           0x0C8u
#define NNQ_CNT_RECENTER_OFFSET          0x0CCu
#define NNQ_CNT_RST_DIV_OFFSET           0x0D0u
#define NNQ_CNT_RST_TMO_OFFSET           0x0D4u
#define NNQ_CNT_RST_SW_OFFSET            0x0D8u
#define NNQ_CNT_VALUE_SHIFT              0u
#define NNQ_CNT_VALUE_MASK               0x0000FFFFu
#define NNQ_CNT_MAX                      0xFFFFu

/* Counter of interrupt bit i, for i = 0 to 6 */
#define NNQ_CNT_OFFSET(i)                (NNQ_CNT_LOCK_OFFSET + 4u * (i))

#define NNQ_SUP_ERR_OFFSET               0x0E0u

/* -----------------------------------------------------------------------------
 * SNR estimate, shadowed control
 * ----------------------------------------------------------------------------- */

/* SNR_LOG2 below 6 acts as 6 */
#define NNQ_SNR_CTRL_OFFSET              0x100u
#define NNQ_SNR_CTRL_RESET               10u
#define NNQ_SNR_CTRL_SNR_LOG2_SHIFT      0u
#define NNQ_SNR_CTRL_SNR_LOG2_MASK       0x0000000Fu

/* SNR_X and SNR_Y share one layout, the value in 1/256 dB, two's complement */
#define NNQ_SNR_X_OFFSET                 0x104u
#define NNQ_SNR_Y_OFFSET                 0x108u
#define NNQ_SNR_VALUE_SHIFT              0u
#define NNQ_SNR_VALUE_MASK               0x0000FFFFu
#define NNQ_SNR_VALID_SHIFT              16u
#define NNQ_SNR_VALID_MASK               0x00010000u

/* -----------------------------------------------------------------------------
 * Timing loop, shadowed control
 * ----------------------------------------------------------------------------- */

#define NNQ_TED_CTRL_OFFSET              0x110u
#define NNQ_TED_CTRL_RESET               0x00070000u
#define NNQ_TED_CTRL_TED_EN_SHIFT        0u
#define NNQ_TED_CTRL_TED_EN_MASK         0x00000001u
#define NNQ_TED_CTRL_KP_SHIFT_SHIFT      8u
#define NNQ_TED_CTRL_KP_SHIFT_MASK       0x00001F00u
#define NNQ_TED_CTRL_KI_SHIFT_SHIFT      16u
#define NNQ_TED_CTRL_KI_SHIFT_MASK       0x001F0000u

#define NNQ_TED_WORD_OFFSET              0x114u
#define NNQ_TED_WORD_VALUE_SHIFT         0u
#define NNQ_TED_WORD_VALUE_MASK          0x0000FFFFu
#define NNQ_TED_INTEG_OFFSET             0x118u

/* -----------------------------------------------------------------------------
 * PRBS checker, shadowed control
 * ----------------------------------------------------------------------------- */

/* A build without the checker reads 0 here and ignores writes */
#define NNQ_PRBS_CTRL_OFFSET             0x120u
#define NNQ_PRBS_CTRL_RESET              3u
#define NNQ_PRBS_CTRL_PRBS_POLY_SHIFT    0u
#define NNQ_PRBS_CTRL_PRBS_POLY_MASK     0x00000003u
#define NNQ_PRBS_CTRL_PRBS_INV_SHIFT     4u
#define NNQ_PRBS_CTRL_PRBS_INV_MASK      0x00000010u

#define NNQ_PRBS_POLY_PRBS7              0u
#define NNQ_PRBS_POLY_PRBS15             1u
#define NNQ_PRBS_POLY_PRBS23             2u
#define NNQ_PRBS_POLY_PRBS31             3u

#define NNQ_PRBS_STATUS_OFFSET           0x124u
#define NNQ_PRBS_STATUS_SYNC_X_SHIFT     0u
#define NNQ_PRBS_STATUS_SYNC_X_MASK      0x00000001u
#define NNQ_PRBS_STATUS_SYNC_Y_SHIFT     1u
#define NNQ_PRBS_STATUS_SYNC_Y_MASK      0x00000002u

/* A write with all four strobes clears the whole count, and counts saturate */
#define NNQ_PRBS_ERR_X_OFFSET            0x128u
#define NNQ_PRBS_ERR_Y_OFFSET            0x12Cu
#define NNQ_PRBS_ERR_MAX                 0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * Tap snapshot and load buffer
 * ----------------------------------------------------------------------------- */

#define NNQ_FILTER_WXX                   0u
#define NNQ_FILTER_WXY                   1u
#define NNQ_FILTER_WYX                   2u
#define NNQ_FILTER_WYY                   3u
#define NNQ_NUM_FILTERS                  4u
#define NNQ_TAPS_PER_FILTER              15u
#define NNQ_FILTER_STRIDE                0x040u
#define NNQ_TAP_WIDTH                    10u

/* Tap words read back each component sign-extended from 10 bits */
#define NNQ_TAP_RE_SHIFT                 0u
#define NNQ_TAP_RE_MASK                  0x0000FFFFu
#define NNQ_TAP_IM_SHIFT                 16u
#define NNQ_TAP_IM_MASK                  0xFFFF0000u

#define NNQ_SNAP_TAP_BASE                0x400u
#define NNQ_SNAP_TAP_OFFSET(f, k)        (NNQ_SNAP_TAP_BASE + NNQ_FILTER_STRIDE * (f) + 4u * (k))
#define NNQ_SNAP_PHASE_OFFSET            0x500u
#define NNQ_SNAP_PHASE_D_SHIFT           0u
#define NNQ_SNAP_PHASE_D_MASK            0x00000001u

/* A load tap write takes bits 9:0 and 25:16 */
#define NNQ_LOAD_TAP_BASE                0x800u
#define NNQ_LOAD_TAP_OFFSET(f, k)        (NNQ_LOAD_TAP_BASE + NNQ_FILTER_STRIDE * (f) + 4u * (k))
#define NNQ_LOAD_TAP_RESET               0x00000000u
#define NNQ_LOAD_TAP_RE_MASK             0x000003FFu
#define NNQ_LOAD_TAP_IM_MASK             0x03FF0000u
#define NNQ_LOAD_PHASE_OFFSET            0x900u
#define NNQ_LOAD_PHASE_RESET             0x00000000u
#define NNQ_LOAD_PHASE_D_SHIFT           0u
#define NNQ_LOAD_PHASE_D_MASK            0x00000001u

#endif /* NNQ_REGS_H */
