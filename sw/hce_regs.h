/* ============================================================================
 * hce_regs.h  Hernani-CE register map for software
 * ============================================================================ */
#ifndef HCE_REGS_H
#define HCE_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Block constants
 * ---------------------------------------------------------------------------- */
#define HCE_ID_VALUE              0x48434531u  /* "HCE1" */
#define HCE_TAPS                  12u
#define HCE_OUTPUTS               2u
#define HCE_LANES                 4u
#define HCE_MAP_BYTES             0x8000u

/* ----------------------------------------------------------------------------
 * Global and timebase registers
 * ---------------------------------------------------------------------------- */
#define HCE_REG_ID                0x0000u
#define HCE_REG_CONFIG            0x0004u
#define HCE_REG_LATENCY           0x0008u
#define HCE_REG_COMMIT_LEAD       0x000Cu
#define HCE_REG_S_MIN             0x0010u
#define HCE_REG_STATUS            0x0020u
#define HCE_REG_IRQ_EN            0x0024u
#define HCE_REG_CLAMP             0x0028u
#define HCE_REG_COUNT_LO          0x0030u
#define HCE_REG_COUNT_HI          0x0034u
#define HCE_REG_TRIG_LO           0x0038u
#define HCE_REG_TRIG_HI           0x003Cu

/* CONFIG */
#define HCE_CONFIG_BUILD_SHIFT    0u
#define HCE_CONFIG_BUILD_MASK     0x0000000Fu
#define HCE_CONFIG_TAPS_SHIFT     8u
#define HCE_CONFIG_TAPS_MASK      0x0000FF00u
#define HCE_CONFIG_W_SHIFT        16u
#define HCE_CONFIG_W_MASK         0x00FF0000u
#define HCE_CONFIG_M_SHIFT        24u
#define HCE_CONFIG_M_MASK         0xFF000000u
#define HCE_BUILD_DUPLEX          0u
#define HCE_BUILD_ARRAY           1u

/* LATENCY */
#define HCE_LATENCY_MASK          0x000000FFu

/* STATUS and IRQ_EN */
#define HCE_ST_LATE               (1u << 0)
#define HCE_ST_BUSY               (1u << 1)
#define HCE_ST_PROG_ERR           (1u << 2)
#define HCE_ST_UNDERRUN           (1u << 3)
#define HCE_ST_CLAMP              (1u << 4)
#define HCE_ST_SAT                (1u << 5)
#define HCE_ST_TRIG               (1u << 6)
#define HCE_ST_COMMIT             (1u << 7)
#define HCE_ST_BANK0_FREE         (1u << 8)
#define HCE_ST_BANK1_FREE         (1u << 9)
#define HCE_ST_PLAY_END           (1u << 10)
#define HCE_ST_ALL                0x000007FFu

/* CLAMP, one bit per tap */
#define HCE_CLAMP_TAP(tap)        (1u << (tap))
#define HCE_CLAMP_ALL             0x00000FFFu

/* ----------------------------------------------------------------------------
 * Per-output registers
 * ---------------------------------------------------------------------------- */
#define HCE_REG_OUT_BASE          0x0100u
#define HCE_REG_OUT_STRIDE        0x0040u
#define HCE_OUT_CTRL              0x00u
#define HCE_OUT_ATTEN             0x04u
#define HCE_OUT_NOISE_LEVEL       0x08u
#define HCE_OUT_NOISE_CTRL        0x0Cu
#define HCE_OUT_SEED0             0x10u
#define HCE_OUT_SEED1             0x14u
#define HCE_OUT_SEED2             0x18u
#define HCE_OUT_SEED3             0x1Cu
#define HCE_OUT_SAT_I             0x20u
#define HCE_OUT_SAT_Q             0x24u
#define HCE_OUT_SAT_CLEAR         0x28u
#define HCE_REG_OUT(output, offset) \
    (HCE_REG_OUT_BASE + HCE_REG_OUT_STRIDE * (output) + (offset))

/* OUT_CTRL */
#define HCE_OUT_CTRL_OFFSET_BINARY (1u << 0)

/* ATTEN, scale 2^-15 */
#define HCE_ATTEN_MASK            0x0000FFFFu
#define HCE_ATTEN_UNITY           0x00008000u

/* NOISE_LEVEL, mantissa * 2^(exponent - 12) DAC LSB rms */
#define HCE_NOISE_MANTISSA_SHIFT  0u
#define HCE_NOISE_MANTISSA_MASK   0x0000FFFFu
#define HCE_NOISE_EXPONENT_SHIFT  16u
#define HCE_NOISE_EXPONENT_MASK   0x000F0000u
#define HCE_NOISE_LEVEL(mantissa, exponent) \
    ((((uint32_t)(exponent) << 16) & HCE_NOISE_EXPONENT_MASK) | \
     ((uint32_t)(mantissa) & HCE_NOISE_MANTISSA_MASK))

/* NOISE_CTRL and SAT_CLEAR */
#define HCE_NOISE_CTRL_RESEED     (1u << 0)
#define HCE_SAT_CLEAR_BOTH        (1u << 0)

/* ----------------------------------------------------------------------------
 * Commit and playback registers
 * ---------------------------------------------------------------------------- */
#define HCE_REG_COMMIT_LO         0x0200u
#define HCE_REG_COMMIT_HI         0x0204u
#define HCE_REG_COMMIT_CTRL       0x0208u
#define HCE_REG_SEQ_STATE         0x020Cu
#define HCE_REG_PLAY_CTRL         0x0300u
#define HCE_REG_BANK0_ARM         0x0304u
#define HCE_REG_BANK1_ARM         0x0308u
#define HCE_REG_START_LO          0x0310u
#define HCE_REG_START_HI          0x0314u

/* COMMIT_CTRL */
#define HCE_COMMIT_MASK           0x00000FFFu
#define HCE_COMMIT_CANCEL         (1u << 31)

/* SEQ_STATE */
#define HCE_SEQ_PENDING           (1u << 0)
#define HCE_SEQ_ARMED             (1u << 1)
#define HCE_SEQ_RUNNING           (1u << 2)
#define HCE_SEQ_BANK0_OWNED       (1u << 4)
#define HCE_SEQ_BANK1_OWNED       (1u << 5)

/* PLAY_CTRL */
#define HCE_PLAY_START            (1u << 0)
#define HCE_PLAY_ARM_TRIGGER      (1u << 1)
#define HCE_PLAY_STOP             (1u << 2)

/* BANK0_ARM and BANK1_ARM, entry count 1 to 128 */
#define HCE_BANK_COUNT_MASK       0x000000FFu

/* ----------------------------------------------------------------------------
 * Staging set and scenario RAM
 * ---------------------------------------------------------------------------- */
#define HCE_REG_STAGE_BASE        0x1000u
#define HCE_REG_SCEN_BASE         0x4000u
#define HCE_RECORD_STRIDE         0x0040u
#define HCE_SCEN_RECORDS          256u
#define HCE_BANK_RECORDS          128u
#define HCE_STAGE_ADDR(tap, word) \
    (HCE_REG_STAGE_BASE + HCE_RECORD_STRIDE * (tap) + 4u * (word))
#define HCE_SCEN_ADDR(record, word) \
    (HCE_REG_SCEN_BASE + HCE_RECORD_STRIDE * (record) + 4u * (word))

/* ----------------------------------------------------------------------------
 * Tap record
 * ---------------------------------------------------------------------------- */
#define HCE_RECORD_WORDS          16u
#define HCE_W_CONTROL             0u
#define HCE_W_DELAY_LO            1u
#define HCE_W_DELAY_HI            2u
#define HCE_W_RATE                3u
#define HCE_W_PHASE               4u
#define HCE_W_FREQ                5u
#define HCE_W_GAIN                6u
#define HCE_W_STEP_I              7u
#define HCE_W_STEP_Q              8u
#define HCE_W_RAMP                9u
#define HCE_W_OFFSET0             10u
#define HCE_W_OFFSET1             11u
#define HCE_W_POFFSET             12u
#define HCE_W_RESERVED            13u
#define HCE_W_TIME_LO             14u
#define HCE_W_TIME_HI             15u

/* CONTROL */
#define HCE_C_LD_DELAY            (1u << 0)
#define HCE_C_LD_RATE             (1u << 1)
#define HCE_C_LD_PHASE            (1u << 2)
#define HCE_C_LD_FREQ             (1u << 3)
#define HCE_C_LD_GAIN             (1u << 4)
#define HCE_C_LD_ENABLE           (1u << 5)
#define HCE_C_LD_OFFSET           (1u << 6)
#define HCE_C_LD_ALL              0x0000007Fu
#define HCE_C_ENABLE              (1u << 8)
#define HCE_C_TAP_SHIFT           16u
#define HCE_C_TAP_MASK            0x000F0000u
#define HCE_C_TAP(tap)            (((uint32_t)(tap) << HCE_C_TAP_SHIFT) & HCE_C_TAP_MASK)
#define HCE_C_LAST_GROUP          (1u << 30)
#define HCE_C_LAST_SCENARIO       (1u << 31)

/* DELAY, unsigned 13.40 samples split over two words */
#define HCE_DELAY_HI_MASK         0x001FFFFFu
#define HCE_DELAY_FRAC_BITS       40u

/* GAIN, two 16-bit targets of scale 2^-14 */
#define HCE_GAIN_I_SHIFT          0u
#define HCE_GAIN_Q_SHIFT          16u
#define HCE_GAIN_UNITY            0x4000u

/* RAMP, OFFSET0, OFFSET1 and POFFSET */
#define HCE_RAMP_MASK             0x0000FFFFu
#define HCE_OFFSET_MASK           0x000FFFFFu
#define HCE_OFFSET_MAX            0x00080000u  /* 8.0 samples */
#define HCE_POFFSET0_SHIFT        0u
#define HCE_POFFSET1_SHIFT        16u

#endif
