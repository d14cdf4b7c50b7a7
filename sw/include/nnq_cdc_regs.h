/* =============================================================================
 * nnq_cdc_regs.h : CD compensator register offsets, fields and reset values
 * ============================================================================= */

#ifndef NNQ_CDC_REGS_H
#define NNQ_CDC_REGS_H

/* -----------------------------------------------------------------------------
 * Identification and build
 * ----------------------------------------------------------------------------- */

#define NNQ_CDC_ID_OFFSET                    0x000u
#define NNQ_CDC_ID_VALUE                     0x4E4ECD01u

#define NNQ_CDC_BUILD_OFFSET                 0x004u
#define NNQ_CDC_BUILD_LOG2_N_SHIFT           0u
#define NNQ_CDC_BUILD_LOG2_N_MASK            0x0000000Fu
#define NNQ_CDC_BUILD_S_SHIFT                8u
#define NNQ_CDC_BUILD_S_MASK                 0x0000FF00u

/* -----------------------------------------------------------------------------
 * Command and status
 * ----------------------------------------------------------------------------- */

/* A CMD write with both bits set is refused with PSLVERR */
#define NNQ_CDC_CMD_OFFSET                   0x008u
#define NNQ_CDC_CMD_COMMIT_SHIFT             0u
#define NNQ_CDC_CMD_COMMIT_MASK              0x00000001u
#define NNQ_CDC_CMD_SWAP_SHIFT               1u
#define NNQ_CDC_CMD_SWAP_MASK                0x00000002u

#define NNQ_CDC_STATUS_OFFSET                0x00Cu
#define NNQ_CDC_STATUS_BUSY_SHIFT            0u
#define NNQ_CDC_STATUS_BUSY_MASK             0x00000001u
#define NNQ_CDC_STATUS_PENDING_SHIFT         1u
#define NNQ_CDC_STATUS_PENDING_MASK          0x00000002u
#define NNQ_CDC_STATUS_SOURCE_SHIFT          2u
#define NNQ_CDC_STATUS_SOURCE_MASK           0x0000000Cu
#define NNQ_CDC_STATUS_SWAP_COUNT_SHIFT      8u
#define NNQ_CDC_STATUS_SWAP_COUNT_MASK       0x0000FF00u

/* Source codes of the active set in STATUS */
#define NNQ_CDC_SOURCE_RESET                 0u
#define NNQ_CDC_SOURCE_ENGINE                1u
#define NNQ_CDC_SOURCE_SOFTWARE              2u

/* -----------------------------------------------------------------------------
 * Dispersion settings
 * ----------------------------------------------------------------------------- */

/* BETA is a 20-bit two's complement word */
#define NNQ_CDC_BETA_OFFSET                  0x010u
#define NNQ_CDC_BETA_RESET                   0x00000000u
#define NNQ_CDC_BETA_VALUE_SHIFT             0u
#define NNQ_CDC_BETA_VALUE_MASK              0x000FFFFFu

/* 1024 is a gain of 1.0 */
#define NNQ_CDC_GAIN_OFFSET                  0x014u
#define NNQ_CDC_GAIN_RESET                   0x00000400u
#define NNQ_CDC_GAIN_VALUE_SHIFT             0u
#define NNQ_CDC_GAIN_VALUE_MASK              0x000007FFu

/* -----------------------------------------------------------------------------
 * Staging and active coefficient sets
 * ----------------------------------------------------------------------------- */

/* The address fields hold log2(N) bits, so mask with (N - 1) */
#define NNQ_CDC_STG_ADDR_OFFSET              0x020u
#define NNQ_CDC_STG_ADDR_RESET               0x00000000u
#define NNQ_CDC_STG_DATA_OFFSET              0x024u
#define NNQ_CDC_ACT_ADDR_OFFSET              0x028u
#define NNQ_CDC_ACT_ADDR_RESET               0x00000000u
#define NNQ_CDC_ACT_DATA_OFFSET              0x02Cu
#define NNQ_CDC_ADDR_BIN_SHIFT               0u
#define NNQ_CDC_ADDR_BIN_MASK(n)             ((n) - 1u)

/* STG_DATA and ACT_DATA share one layout of two 12-bit components */
#define NNQ_CDC_COEF_RE_SHIFT                0u
#define NNQ_CDC_COEF_RE_MASK                 0x00000FFFu
#define NNQ_CDC_COEF_IM_SHIFT                16u
#define NNQ_CDC_COEF_IM_MASK                 0x0FFF0000u
#define NNQ_CDC_COEF_ONE                     1024

/* -----------------------------------------------------------------------------
 * Dispersion monitor
 * ----------------------------------------------------------------------------- */

#define NNQ_CDC_MON_CTRL_OFFSET              0x030u
#define NNQ_CDC_MON_CTRL_RESET               0x00000B00u
#define NNQ_CDC_MON_CTRL_EN_SHIFT            0u
#define NNQ_CDC_MON_CTRL_EN_MASK             0x00000001u
#define NNQ_CDC_MON_CTRL_LOG2_BLOCKS_SHIFT   8u
#define NNQ_CDC_MON_CTRL_LOG2_BLOCKS_MASK    0x00000F00u

#define NNQ_CDC_MON_STATUS_OFFSET            0x034u
#define NNQ_CDC_MON_STATUS_COUNT_SHIFT       0u
#define NNQ_CDC_MON_STATUS_COUNT_MASK        0x0000FFFFu
#define NNQ_CDC_MON_STATUS_STAMP_SHIFT       16u
#define NNQ_CDC_MON_STATUS_STAMP_MASK        0x00FF0000u

/* The 48-bit results are split into a low word and 16 high bits */
#define NNQ_CDC_MON_X_LO_OFFSET              0x038u
#define NNQ_CDC_MON_X_HI_OFFSET              0x03Cu
#define NNQ_CDC_MON_Y_LO_OFFSET              0x040u
#define NNQ_CDC_MON_Y_HI_OFFSET              0x044u
#define NNQ_CDC_MON_HI_MASK                  0x0000FFFFu

/* Selects 0 to 7 take the even half, 8 to 15 the odd half. PAIR holds
 * log2(N/4) bits. */
#define NNQ_CDC_MON_SELS                     16u
#define NNQ_CDC_MON_SEL0_OFFSET              0x080u
#define NNQ_CDC_MON_SEL_OFFSET(s)            (NNQ_CDC_MON_SEL0_OFFSET + 4u * (s))
#define NNQ_CDC_MON_SEL_RESET                0x00000000u
#define NNQ_CDC_MON_SEL_PAIR_SHIFT           0u
#define NNQ_CDC_MON_SEL_PAIR_MASK(n)         ((n) / 4u - 1u)
#define NNQ_CDC_MON_SEL_EN_SHIFT             8u
#define NNQ_CDC_MON_SEL_EN_MASK              0x00000100u

/* -----------------------------------------------------------------------------
 * Saturation counters
 * ----------------------------------------------------------------------------- */

/* Any write clears a counter, and counters hold at the maximum */
#define NNQ_CDC_SAT_X_OFFSET                 0x048u
#define NNQ_CDC_SAT_Y_OFFSET                 0x04Cu
#define NNQ_CDC_SAT_MAX                      0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * Interrupts
 * ----------------------------------------------------------------------------- */

/* The bits are the same in IRQ_STATUS and IRQ_ENABLE */
#define NNQ_CDC_IRQ_STATUS_OFFSET            0x050u
#define NNQ_CDC_IRQ_ENABLE_OFFSET            0x054u
#define NNQ_CDC_IRQ_ENABLE_RESET             0x00000000u
#define NNQ_CDC_IRQ_EVENTS_MASK              0x0000000Fu

#define NNQ_CDC_IRQ_ENGINE                   0x00000001u
#define NNQ_CDC_IRQ_SWAP                     0x00000002u
#define NNQ_CDC_IRQ_MONITOR                  0x00000004u
#define NNQ_CDC_IRQ_SAT                      0x00000008u

#endif /* NNQ_CDC_REGS_H */
