/* ============================================================================
 * hce_cir_regs.h  Hernani-CE CIR accumulator register map for software
 * ============================================================================ */
#ifndef HCE_CIR_REGS_H
#define HCE_CIR_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Block constants
 * ---------------------------------------------------------------------------- */
#define HCE_CIR_ID_VALUE          0x48434952u  /* "HCIR" */
#define HCE_CIR_LANES             4u
#define HCE_CIR_MAP_BYTES         0x8000u
#define HCE_CIR_K_MAX             127u
#define HCE_CIR_S_MAX             16u
#define HCE_CIR_N_MAX             4096u
#define HCE_CIR_P_MIN             64u
#define HCE_CIR_P_MAX             2048u
#define HCE_CIR_NL_MAX            10u
#define HCE_CIR_W_MAX             1023u

/* ----------------------------------------------------------------------------
 * Global and timebase registers
 * ---------------------------------------------------------------------------- */
#define HCE_CIR_REG_ID            0x0000u
#define HCE_CIR_REG_LEADS         0x0004u
#define HCE_CIR_REG_DONE_FIXED    0x0008u
#define HCE_CIR_REG_STATUS        0x0020u
#define HCE_CIR_REG_IRQ_EN        0x0024u
#define HCE_CIR_REG_COUNT_LO      0x0030u
#define HCE_CIR_REG_COUNT_HI      0x0034u
#define HCE_CIR_REG_TRIG_LO       0x0038u
#define HCE_CIR_REG_TRIG_HI       0x003Cu

/* LEADS, clocks from the start to t0 */
#define HCE_CIR_LEADS_L0_SHIFT    0u
#define HCE_CIR_LEADS_L0_MASK     0x000000FFu
#define HCE_CIR_LEADS_L1_SHIFT    8u
#define HCE_CIR_LEADS_L1_MASK     0x0000FF00u

/* DONE_FIXED, clocks */
#define HCE_CIR_DONE_FIXED_MASK   0x0000FFFFu

/* STATUS and IRQ_EN */
#define HCE_CIR_ST_DONE           (1u << 0)
#define HCE_CIR_ST_BUSY           (1u << 1)
#define HCE_CIR_ST_CONFIG         (1u << 2)
#define HCE_CIR_ST_LATE           (1u << 3)
#define HCE_CIR_ST_TRIG           (1u << 4)
#define HCE_CIR_ST_ALL            0x0000001Fu

/* ----------------------------------------------------------------------------
 * Run control
 * ---------------------------------------------------------------------------- */
#define HCE_CIR_REG_CTRL          0x0010u
#define HCE_CIR_REG_STATE         0x0014u

/* CTRL */
#define HCE_CIR_START_MASK        0x00000003u
#define HCE_CIR_START_NOW         1u
#define HCE_CIR_START_AT_TIME     2u
#define HCE_CIR_START_AT_TRIGGER  3u
#define HCE_CIR_CTRL_ABORT        (1u << 4)

/* STATE */
#define HCE_CIR_PHASE_MASK        0x00000007u
#define HCE_CIR_PHASE_IDLE        0u
#define HCE_CIR_PHASE_ARMED       1u
#define HCE_CIR_PHASE_ACCUMULATE  2u
#define HCE_CIR_PHASE_CORRELATE   3u
#define HCE_CIR_PHASE_DETECT      4u
#define HCE_CIR_PHASE_DONE        5u
#define HCE_CIR_STATE_VALID       (1u << 8)

/* ----------------------------------------------------------------------------
 * Configuration registers
 * ---------------------------------------------------------------------------- */
#define HCE_CIR_REG_CODE_LEN      0x0040u
#define HCE_CIR_REG_SPACING       0x0044u
#define HCE_CIR_REG_SYMBOLS       0x0048u
#define HCE_CIR_REG_NOISE_WIN     0x004Cu
#define HCE_CIR_REG_SEARCH        0x0050u
#define HCE_CIR_REG_THRESH        0x0054u
#define HCE_CIR_REG_START_LO      0x0058u
#define HCE_CIR_REG_START_HI      0x005Cu
#define HCE_CIR_REG_CODE0         0x0060u
#define HCE_CIR_CODE_REGS         8u
#define HCE_CIR_REG_CODE(index)   (HCE_CIR_REG_CODE0 + 4u * (index))

/* CODE_LEN, SPACING, SYMBOLS and SEARCH */
#define HCE_CIR_K_MASK            0x0000007Fu
#define HCE_CIR_S_MASK            0x0000001Fu
#define HCE_CIR_N_MASK            0x00001FFFu
#define HCE_CIR_W_MASK            0x000003FFu

/* NOISE_WIN, start tap and log2 length */
#define HCE_CIR_NS_SHIFT          0u
#define HCE_CIR_NS_MASK           0x000007FFu
#define HCE_CIR_NL_SHIFT          16u
#define HCE_CIR_NL_MASK           0x000F0000u
#define HCE_CIR_NOISE_WIN(start, log2_length) \
    ((((uint32_t)(log2_length) << 16) & HCE_CIR_NL_MASK) | \
     ((uint32_t)(start) & HCE_CIR_NS_MASK))

/* THRESH, noise factor 8.8 and peak factor 0.8 */
#define HCE_CIR_NF_SHIFT          0u
#define HCE_CIR_NF_MASK           0x0000FFFFu
#define HCE_CIR_PF_SHIFT          16u
#define HCE_CIR_PF_MASK           0x00FF0000u
#define HCE_CIR_THRESH(noise_factor, peak_factor) \
    ((((uint32_t)(peak_factor) << 16) & HCE_CIR_PF_MASK) | \
     ((uint32_t)(noise_factor) & HCE_CIR_NF_MASK))

/* Code entries, 16 to a register: bit 0 nonzero, bit 1 negative */
#define HCE_CIR_CODE_ZERO         0u
#define HCE_CIR_CODE_PLUS         1u
#define HCE_CIR_CODE_MINUS        3u
#define HCE_CIR_CODE_ENTRIES      16u
#define HCE_CIR_CODE_SHIFT(entry) (2u * ((entry) % HCE_CIR_CODE_ENTRIES))

/* ----------------------------------------------------------------------------
 * Results
 * ---------------------------------------------------------------------------- */
#define HCE_CIR_REG_RESULT        0x0080u
#define HCE_CIR_REG_SCALE         0x0084u
#define HCE_CIR_REG_T0_LO         0x0088u
#define HCE_CIR_REG_T0_HI         0x008Cu
#define HCE_CIR_REG_PEAK_INDEX    0x0090u
#define HCE_CIR_REG_PEAK_LO       0x0094u
#define HCE_CIR_REG_PEAK_HI       0x0098u
#define HCE_CIR_REG_NOISE_LO      0x009Cu
#define HCE_CIR_REG_NOISE_HI      0x00A0u
#define HCE_CIR_REG_THRESH_LO     0x00A4u
#define HCE_CIR_REG_THRESH_HI     0x00A8u
#define HCE_CIR_REG_EDGE_INDEX    0x00ACu
#define HCE_CIR_REG_EDGE_POWER_LO 0x00B0u
#define HCE_CIR_REG_EDGE_POWER_HI 0x00B4u
#define HCE_CIR_REG_BEFORE_LO     0x00B8u
#define HCE_CIR_REG_BEFORE_HI     0x00BCu
#define HCE_CIR_REG_EDGE_FRAC     0x00C0u
#define HCE_CIR_REG_TS_FRAC       0x00C4u
#define HCE_CIR_REG_TS_LO         0x00C8u
#define HCE_CIR_REG_TS_HI         0x00CCu

/* RESULT */
#define HCE_CIR_RESULT_VALID      (1u << 0)
#define HCE_CIR_RESULT_NOT_FOUND  (1u << 1)
#define HCE_CIR_RESULT_AT_START   (1u << 2)

/* SCALE, PEAK_INDEX, EDGE_INDEX, upper words of 36- and 44-bit values */
#define HCE_CIR_SCALE_MASK        0x0000001Fu
#define HCE_CIR_INDEX_MASK        0x000007FFu
#define HCE_CIR_POWER_HI_MASK     0x0000000Fu
#define HCE_CIR_THRESH_HI_MASK    0x00000FFFu
#define HCE_CIR_FRAC_MASK         0x0000FFFFu

/* ----------------------------------------------------------------------------
 * CIR window, I and Q words of tap tau, readable while RESULT_VALID is set
 * ---------------------------------------------------------------------------- */
#define HCE_CIR_WINDOW_BASE       0x4000u
#define HCE_CIR_WINDOW_TAPS       2048u
#define HCE_CIR_WINDOW_I(tau)     (HCE_CIR_WINDOW_BASE + 8u * (tau))
#define HCE_CIR_WINDOW_Q(tau)     (HCE_CIR_WINDOW_BASE + 8u * (tau) + 4u)

#endif
