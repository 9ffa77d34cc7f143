/* =============================================================================
 * dmd_regs.h : Datca-MLD register offsets, fields and reset values
 * ============================================================================= */

#ifndef DMD_REGS_H
#define DMD_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------- */
#define DMD_ID                    0x000u
#define DMD_BUILD                 0x004u
#define DMD_LATENCY               0x008u
#define DMD_CTRL                  0x00Cu
#define DMD_STATUS                0x010u
#define DMD_IRQ_ENABLE            0x014u
#define DMD_HOLD_LIMIT            0x018u
#define DMD_CNT_VECTORS           0x020u
#define DMD_CNT_RECORDS           0x024u
#define DMD_CNT_WRITES            0x028u
#define DMD_CNT_NOCHAN            0x02Cu
#define DMD_CNT_STALE             0x030u
#define DMD_CNT_RANGE             0x034u
#define DMD_CNT_HOLD              0x038u
#define DMD_CNT_CHAN              0x03Cu
#define DMD_CNT_MODE              0x040u
#define DMD_CNT_SATURATED         0x044u
#define DMD_CNT_CLIPPED           0x048u
#define DMD_CNT_PRIOR             0x04Cu

/* -----------------------------------------------------------------------------
 * Context registers
 * ----------------------------------------------------------------------------- */
#define DMD_CTX_BASE              0x100u
#define DMD_CTX_STRIDE            0x040u
#define DMD_CTX_COUNT             4u
#define DMD_CTX_REG(ctx, ofs)     (DMD_CTX_BASE + DMD_CTX_STRIDE * (uint32_t)(ctx) + (ofs))

#define DMD_CTX_MODE              0x00u
#define DMD_CTX_N0                0x04u
#define DMD_CTX_LLR               0x08u
#define DMD_CTX_LABEL0            0x0Cu
#define DMD_CTX_LABEL1            0x10u
#define DMD_CTX_STORE             0x14u
#define DMD_CTX_ARM               0x18u
#define DMD_CTX_STATE             0x1Cu
#define DMD_CTX_SIGMA             0x20u
#define DMD_CTX_N0_DERIVED        0x24u
#define DMD_CTX_ACTIVE_MODE       0x28u
#define DMD_CTX_ACTIVE_N0         0x2Cu
#define DMD_CTX_CNT               0x30u
#define DMD_CTX_NRX               0x34u
#define DMD_CTX_ACTIVE_NRX        0x38u
#define DMD_CTX_PRIOR_GAIN        0x3Cu

/* -----------------------------------------------------------------------------
 * Adaptive context registers
 * ----------------------------------------------------------------------------- */
#define DMD_ADAPT_BASE            0x200u
#define DMD_ADAPT_STRIDE          0x040u
#define DMD_ADAPT_REG(ctx, ofs)   (DMD_ADAPT_BASE + DMD_ADAPT_STRIDE * (uint32_t)(ctx) + (ofs))

#define DMD_ADAPT_ADAPT           0x00u
#define DMD_ADAPT_THRESH1         0x04u
#define DMD_ADAPT_THRESH2         0x08u
#define DMD_ADAPT_THRESH3         0x0Cu
#define DMD_ADAPT_BINS            0x10u
#define DMD_ADAPT_ACTIVE_ADAPT    0x14u
#define DMD_ADAPT_ACTIVE_THRESH1  0x18u
#define DMD_ADAPT_ACTIVE_THRESH2  0x1Cu
#define DMD_ADAPT_ACTIVE_THRESH3  0x20u
#define DMD_ADAPT_ACTIVE_BINS     0x24u
#define DMD_ADAPT_CNT_BIN0        0x28u
#define DMD_ADAPT_CNT_BIN1        0x2Cu
#define DMD_ADAPT_CNT_BIN2        0x30u
#define DMD_ADAPT_CNT_BIN3        0x34u

/* b = 1 to 3 for thresholds, 0 to 3 for counts */
#define DMD_ADAPT_THRESH(b)        (0x04u * (uint32_t)(b))
#define DMD_ADAPT_ACTIVE_THRESH(b) (0x14u + 0x04u * (uint32_t)(b))
#define DMD_ADAPT_CNT_BIN(b)       (0x28u + 0x04u * (uint32_t)(b))

/* -----------------------------------------------------------------------------
 * Fields, as shift and mask of the field at bit 0
 * ----------------------------------------------------------------------------- */
#define DMD_ID_VALUE              0x444D4401u

#define DMD_BUILD_NSS_MAX_SHIFT   0u
#define DMD_BUILD_NSS_MAX_MASK    0x7u
#define DMD_BUILD_NRX_MAX_SHIFT   4u
#define DMD_BUILD_NRX_MAX_MASK    0xFu
#define DMD_BUILD_K_MAX_SHIFT     8u
#define DMD_BUILD_K_MAX_MASK      0x1Fu
#define DMD_BUILD_TONES_SHIFT     16u
#define DMD_BUILD_TONES_MASK      0xFFFu
#define DMD_BUILD_LLR_W_SHIFT     28u
#define DMD_BUILD_LLR_W_MASK      0xFu

#define DMD_LATENCY_MASK          0xFFu

#define DMD_CTRL_CNT_CLEAR        (1u << 0)

#define DMD_STATUS_NOCHAN         (1u << 0)
#define DMD_STATUS_STALE          (1u << 1)
#define DMD_STATUS_RANGE          (1u << 2)
#define DMD_STATUS_HOLD           (1u << 3)
#define DMD_STATUS_CHAN           (1u << 4)
#define DMD_STATUS_MODE           (1u << 5)
#define DMD_STATUS_PRIOR          (1u << 6)
#define DMD_STATUS_ALL            0x7Fu

#define DMD_HOLD_LIMIT_MASK       0xFFFFFFu

#define DMD_MODE_NSS_SHIFT        0u
#define DMD_MODE_NSS_MASK         0x7u
#define DMD_MODE_MOD_SHIFT(n)     (4u + 4u * (uint32_t)(n))
#define DMD_MODE_MOD_MASK         0x7u
#define DMD_MODE_K_SHIFT          20u
#define DMD_MODE_K_MASK           0x1Fu
#define DMD_MODE_M_SHIFT          25u
#define DMD_MODE_M_MASK           0xFu

#define DMD_MOD_QPSK              0u
#define DMD_MOD_QAM16             1u
#define DMD_MOD_QAM64             2u
#define DMD_MOD_QAM256            3u
#define DMD_MOD_QAM1024           4u
#define DMD_MOD_QAM4096           5u

#define DMD_N0_MIN                16u

#define DMD_LLR_SCALE_SHIFT       0u
#define DMD_LLR_SCALE_MASK        0xFFu
#define DMD_LLR_CLIP_SHIFT        8u
#define DMD_LLR_CLIP_MASK         0x7Fu
#define DMD_LLR_EXT               (1u << 16)

#define DMD_LABEL_MAP_SHIFT(k)    (4u * ((uint32_t)(k) & 7u))
#define DMD_LABEL_MAP_MASK        0xFu
#define DMD_LABEL1_INV_SHIFT      16u
#define DMD_LABEL1_INV_MASK       0xFFFu

#define DMD_STORE_BASE_SHIFT      0u
#define DMD_STORE_BASE_MASK       0x7FFu
#define DMD_STORE_LENGTH_SHIFT    16u
#define DMD_STORE_LENGTH_MASK     0xFFFu

#define DMD_ARM_ARM               (1u << 0)
#define DMD_ARM_GEN_SHIFT         4u
#define DMD_ARM_GEN_MASK          0x3u
#define DMD_ARM_AHEAD_MIN         1u
#define DMD_ARM_AHEAD_MAX         2u

#define DMD_NRX_SHIFT             0u
#define DMD_NRX_MASK              0xFu

#define DMD_STATE_STATE_SHIFT     0u
#define DMD_STATE_STATE_MASK      0x3u
#define DMD_STATE_GEN_SHIFT       4u
#define DMD_STATE_GEN_MASK        0x3u
#define DMD_STATE_FAILED          (1u << 6)
#define DMD_STATE_FAIL_GEN_SHIFT  8u
#define DMD_STATE_FAIL_GEN_MASK   0x3u
#define DMD_STATE_INFLIGHT_SHIFT  16u
#define DMD_STATE_INFLIGHT_MASK   0xFFu

#define DMD_STATE_EMPTY           0u
#define DMD_STATE_READY           1u
#define DMD_STATE_DRAIN           2u
#define DMD_STATE_WRITE           3u

#define DMD_SIGMA_MASK            0xFFFFFu

#define DMD_N0_DERIVED_SHIFT_SHIFT 0u
#define DMD_N0_DERIVED_SHIFT_MASK  0x1Fu
#define DMD_N0_DERIVED_INV_SHIFT   8u
#define DMD_N0_DERIVED_INV_MASK    0x1FFFFu

#define DMD_PRIOR_GAIN_MASK       0x3FFFFu

#define DMD_BIN_COUNT             4u
#define DMD_ADAPT_ENABLE          (1u << 0)
#define DMD_THRESH_MASK           0x7FFFFFu

/* K_b and M_b of bin b = 1 to 3 in BINS */
#define DMD_BINS_K_SHIFT(b)       (10u * ((uint32_t)(b) - 1u))
#define DMD_BINS_K_MASK           0x1Fu
#define DMD_BINS_M_SHIFT(b)       (10u * ((uint32_t)(b) - 1u) + 5u)
#define DMD_BINS_M_MASK           0xFu

#define DMD_RECORD_OK             0u
#define DMD_RECORD_NOCHAN         1u
#define DMD_RECORD_STALE          2u
#define DMD_RECORD_RANGE          3u
#define DMD_RECORD_HOLD           4u
#define DMD_RECORD_PRIOR          5u

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define DMD_RESET_STATUS          0x00000000u
#define DMD_RESET_IRQ_ENABLE      0x00000000u
#define DMD_RESET_HOLD_LIMIT      0x00000000u
#define DMD_RESET_MODE            0x00100001u
#define DMD_RESET_N0              0x00000100u
#define DMD_RESET_LLR             0x00007F10u
#define DMD_RESET_LABEL0          0x76543210u
#define DMD_RESET_LABEL1          0x0000BA98u
#define DMD_RESET_STORE           0x00400000u
#define DMD_RESET_ARM             0x00000000u
#define DMD_RESET_STATE           0x00000000u
#define DMD_RESET_SIGMA           0x00000100u
#define DMD_RESET_N0_DERIVED      0x01000004u
#define DMD_RESET_PRIOR_GAIN      0x00001000u
#define DMD_RESET_ADAPT           0x00000000u
#define DMD_RESET_THRESH          0x00000000u
#define DMD_RESET_BINS            0x00000000u
#define DMD_RESET_CNT_BIN         0x00000000u

/* NRX resets to the build's NRX_MAX, read from BUILD */
#define DMD_RESET_NRX(build)      (((build) >> DMD_BUILD_NRX_MAX_SHIFT) & DMD_BUILD_NRX_MAX_MASK)

#endif /* DMD_REGS_H */
