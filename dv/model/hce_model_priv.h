/* ============================================================================
 * hce_model_priv.h  Reference model state shared between its files
 * ============================================================================ */
#ifndef HCE_MODEL_PRIV_H
#define HCE_MODEL_PRIV_H

#include <stdint.h>
#include "hce_model.h"

/* ----------------------------------------------------------------------------
 * Constants of the specification
 * ---------------------------------------------------------------------------- */
#define HCE_TAPS              12
#define HCE_LANES             4
#define HCE_OUTPUTS           2
#define HCE_INPUTS            2
#define HCE_LATENCY           34
#define HCE_LAT_SETTING       8
#define HCE_COMMIT_LEAD       64
#define HCE_S_MIN             128
#define HCE_GROUP_MAX         12
#define HCE_ID_VALUE          0x48434531u
#define HCE_DMAX              ((INT64_C(1) << 53) - 1)
#define HCE_OFFSET_MAX        0x80000u
#define HCE_OUT_SHIFT         29
#define HCE_NOISE_ALIGN       (INT64_C(1) << 21)
#define HCE_REC_WORDS         16
#define HCE_SCEN_RECORDS      256
#define HCE_BANK_RECORDS      128
#define HCE_STATUS_BITS       11
#define HCE_STATUS_MASK       0x7FFu
#define HCE_TAP_MASK          0xFFFu

/* Flag windows in clocks after the earliest clock */
#define HCE_WINDOW_CLAMP      10
#define HCE_WINDOW_SAT        4
#define HCE_WINDOW_TRIGGER    4
#define HCE_SAT_CLEAR_DELAY   2
#define HCE_SAT_CLEAR_SPREAD  2

/* Host path timing */
#define HCE_STOP_BUSY         15
#define HCE_FIRST_GROUP_CHECK 16
#define HCE_IRQ_READ_LAG      4
#define HCE_IRQ_ENABLE_LAG    2

/* Request order within clock c: the events of output clock c, then the
 * write accepted at c, then the read accepted at c. Sticky flags keep
 * their event and clear times in these positions. */
#define HCE_POS_EVENT(c)      (3 * (int64_t)(c))
#define HCE_POS_WRITE(c)      (3 * (int64_t)(c) + 1)
#define HCE_POS_READ(c)       (3 * (int64_t)(c) + 2)

/* STATUS bits */
#define HCE_ST_LATE           0
#define HCE_ST_BUSY           1
#define HCE_ST_PROG_ERR       2
#define HCE_ST_UNDERRUN       3
#define HCE_ST_CLAMP          4
#define HCE_ST_SAT            5
#define HCE_ST_TRIG           6
#define HCE_ST_COMMIT         7
#define HCE_ST_BANK0_FREE     8
#define HCE_ST_BANK1_FREE     9
#define HCE_ST_PLAY_END       10

/* Record words and CONTROL bits */
#define HCE_W_CONTROL         0
#define HCE_W_DELAY_LO        1
#define HCE_W_DELAY_HI        2
#define HCE_W_RATE            3
#define HCE_W_PHASE           4
#define HCE_W_FREQ            5
#define HCE_W_GAIN            6
#define HCE_W_STEP_I          7
#define HCE_W_STEP_Q          8
#define HCE_W_RAMP            9
#define HCE_W_OFFSET0         10
#define HCE_W_OFFSET1         11
#define HCE_W_POFFSET         12
#define HCE_W_RESERVED        13
#define HCE_W_TIME_LO         14
#define HCE_W_TIME_HI         15

#define HCE_C_LD_DELAY        (1u << 0)
#define HCE_C_LD_RATE         (1u << 1)
#define HCE_C_LD_PHASE        (1u << 2)
#define HCE_C_LD_FREQ         (1u << 3)
#define HCE_C_LD_GAIN         (1u << 4)
#define HCE_C_LD_ENABLE       (1u << 5)
#define HCE_C_LD_OFFSET       (1u << 6)
#define HCE_C_ENABLE          (1u << 8)
#define HCE_C_TAP_SHIFT       16
#define HCE_C_LAST_GROUP      (1u << 30)
#define HCE_C_LAST_SCENARIO   (1u << 31)

/* Ring sizes, powers of two */
#define HCE_HIST_SAMPLES      32768
#define HCE_CLOCK_RING        1024
#define HCE_SETTING_RING      4096
#define HCE_CLEAR_RING        8

/* Three-valued flag and level state */
#define HCE_NO                0
#define HCE_YES               1
#define HCE_MAYBE             2

/* ----------------------------------------------------------------------------
 * Sticky flags and levels with uncertain set times
 * ---------------------------------------------------------------------------- */
/* Flag events and clears are in request order positions, level
 * transitions in clocks. */
struct hce_event {
    int64_t early;
    int64_t late;
    int     optional;
};

struct hce_flag {
    struct hce_event *event;
    int               count;
    int               capacity;
    int64_t           prune;
    int64_t           clear_before;
    int64_t           clear[HCE_CLEAR_RING];
    int               clear_count;
    int               summary;
};

struct hce_transition {
    int64_t  early;
    int64_t  late;
    uint64_t value;
};

#define HCE_LEVEL_DEPTH 32

struct hce_level {
    uint64_t              base;
    struct hce_transition item[HCE_LEVEL_DEPTH];
    int                   count;
};

void     hce_flag_init(struct hce_flag *flag);
void     hce_flag_free(struct hce_flag *flag);
void     hce_flag_event(struct hce_flag *flag, int64_t early, int64_t late, int optional);
void     hce_flag_clear(struct hce_flag *flag, int64_t clock);
void     hce_flag_prune(struct hce_flag *flag, int64_t clock);
int      hce_flag_state(const struct hce_flag *flag, int64_t clock);
int      hce_flag_line(const struct hce_flag *flag, int64_t clock);

void     hce_level_init(struct hce_level *level, uint64_t value);
void     hce_level_set(struct hce_level *level, int64_t early, int64_t late, uint64_t value);
uint64_t hce_level_value(const struct hce_level *level, int64_t clock, uint64_t *mask);
int      hce_level_decided(const struct hce_level *level, int64_t clock);
void     hce_level_prune(struct hce_level *level, int64_t clock);

/* ----------------------------------------------------------------------------
 * Tap state and per-clock lane values
 * ---------------------------------------------------------------------------- */
struct hce_record {
    uint32_t word[HCE_REC_WORDS];
};

struct hce_tap {
    int64_t  delay;
    int32_t  rate;
    uint32_t phase;
    int32_t  freq;
    int64_t  ramp_start;
    uint32_t ramp_length;
    uint32_t gain_start[2];
    int32_t  step[2];
    int16_t  target[2];
    int      enable;
    uint32_t offset[HCE_OUTPUTS];
    uint16_t poffset[HCE_OUTPUTS];
};

struct hce_lanes {
    int64_t  delay[HCE_LANES];
    uint32_t phase[HCE_LANES];
    int16_t  gain_i[HCE_LANES];
    int16_t  gain_q[HCE_LANES];
    uint8_t  enable[HCE_LANES];
    uint32_t offset[HCE_OUTPUTS][HCE_LANES];
    uint16_t poffset[HCE_OUTPUTS][HCE_LANES];
};

struct hce_clock {
    struct hce_lanes tap[HCE_TAPS];
    uint32_t         enabled;
};

/* One commit taking effect at one sample: taps and their records */
struct hce_commit {
    uint64_t          time;
    uint32_t          mask;
    struct hce_record record[HCE_TAPS];
};

/* ----------------------------------------------------------------------------
 * Host commit and playback sequencer
 * ---------------------------------------------------------------------------- */
#define HCE_PLAY_IDLE         0
#define HCE_PLAY_ARMED        1
#define HCE_PLAY_RUNNING      2

struct hce_group {
    int               valid;
    int               late;
    uint64_t          time;
    uint64_t          done;
    int               bank;
    int               end_of_bank;
    int               last_scenario;
    int               draining;
    struct hce_commit commit;
};

struct hce_sequencer {
    int              state;
    uint64_t         start;
    uint64_t         limit;
    int              bank;
    int              record;
    struct hce_group group;
    int              owned[2];
    int              count[2];
    int64_t          arm_clock[2];
    int64_t          trigger_clock;
    int64_t          error_clock;
    int64_t          busy_until;
};

/* ----------------------------------------------------------------------------
 * Noise source
 * ---------------------------------------------------------------------------- */
/* A reseed at clock k first reaches the DAC word launched at E(k + 536) and a
 * level write at k the word launched at E(k + 14), whatever the latency. */
#define HCE_NOISE_RESET_CLOCK (-3)
#define HCE_NOISE_START_LAG   (536 - HCE_LATENCY)
#define HCE_NOISE_CANCEL      513
#define HCE_NOISE_LEVEL_LEAD  (HCE_LATENCY - 14)
#define HCE_NOISE_QUEUE       32

struct hce_noise_gen {
    uint64_t lcg;
    uint64_t add;
    uint32_t mrg[5];
};

struct hce_noise_start {
    int64_t  accepted;
    int64_t  first;
    uint32_t seed[4];
};

struct hce_noise_change {
    int64_t  first;
    uint32_t level;
};

struct hce_noise {
    int                     running;
    uint32_t                level;
    struct hce_noise_gen    gen;
    struct hce_noise_start  start[HCE_NOISE_QUEUE];
    int                     start_count;
    struct hce_noise_change change[HCE_NOISE_QUEUE];
    int                     change_count;
};

/* ----------------------------------------------------------------------------
 * Output settings and results
 * ---------------------------------------------------------------------------- */
#define HCE_SET_FORMAT        0
#define HCE_SET_ATTEN         1

struct hce_setting {
    int64_t  launch;
    int      kind;
    uint32_t value;
};

struct hce_sat_clear {
    int64_t clock;
    int64_t below[2];
    int64_t above[2];
};

struct hce_output {
    uint32_t             out_ctrl;
    uint32_t             atten;
    uint32_t             noise_level;
    uint32_t             seed[4];
    struct hce_noise     noise;

    int                  format;
    uint32_t             att;
    struct hce_setting   setting[HCE_SETTING_RING];
    int64_t              setting_head;
    int64_t              setting_tail;

    int32_t              code_i[HCE_CLOCK_RING][HCE_LANES];
    int32_t              code_q[HCE_CLOCK_RING][HCE_LANES];
    int64_t              sat_total[2];
    int64_t              sat_cum[HCE_CLOCK_RING][2];

    struct hce_sat_clear clear[HCE_CLEAR_RING];
    int                  clear_count;
};

/* ----------------------------------------------------------------------------
 * Whole model
 * ---------------------------------------------------------------------------- */
struct hce_model {
    int                  build;
    int64_t              now;
    int64_t              tap_clock;
    int64_t              out_clock;

    struct hce_tap       tap[HCE_TAPS];
    struct hce_clock     clock[HCE_CLOCK_RING];

    int16_t              hist_i[HCE_INPUTS][HCE_HIST_SAMPLES];
    int16_t              hist_q[HCE_INPUTS][HCE_HIST_SAMPLES];
    int64_t              hist_words[HCE_INPUTS];

    struct hce_output    out[HCE_OUTPUTS];

    uint32_t             irq_en;
    int64_t              irq_en_clock[HCE_CLEAR_RING];
    uint32_t             irq_en_value[HCE_CLEAR_RING];
    int                  irq_en_count;
    uint32_t             commit_lo;
    uint32_t             commit_hi;
    uint32_t             count_shadow;
    struct hce_record    staging[HCE_TAPS];
    struct hce_record    ram[HCE_SCEN_RECORDS];
    uint16_t             ram_known[HCE_SCEN_RECORDS];

    struct hce_flag      status[HCE_STATUS_BITS];
    struct hce_flag      clamp[HCE_TAPS];
    struct hce_level     pending_level;
    struct hce_level     armed_level;
    struct hce_level     running_level;
    struct hce_level     owned_level[2];
    struct hce_level     playing_level[2];
    struct hce_level     trig_level;
    struct hce_level     start_level;

    int                  pending;
    struct hce_commit    host;
    struct hce_sequencer seq;

    int                  write_decided;
};

extern struct hce_model *hce_md;
extern int               hce_playback_built;

/* ----------------------------------------------------------------------------
 * Internal calls between the model files
 * ---------------------------------------------------------------------------- */

/* rnd(a, k) = floor((a + 2^(k-1)) / 2^k). Signed right shifts are arithmetic
 * with the compilers this model supports. */
static inline int64_t hce_rnd(int64_t value, int shift)
{
    return (value + (INT64_C(1) << (shift - 1))) >> shift;
}

int64_t  hce_clampd(int64_t value, int *outside);
int16_t  hce_gain_at(const struct hce_tap *tap, int component, int64_t sample);
void     hce_tap_reset(struct hce_tap *tap);
void     hce_tap_step(int64_t clock);

void     hce_seq_reset(void);
void     hce_seq_clock(int64_t clock, struct hce_commit **commit, int *count);
void     hce_seq_after_clock(int64_t clock);
void     hce_seq_start(int64_t clock, uint64_t start);
void     hce_seq_arm_trigger(int64_t clock);
void     hce_seq_stop(int64_t clock);
int      hce_seq_busy(int64_t clock);
void     hce_status_event(int bit, int64_t early, int64_t late, int optional);
void     hce_write_event(int bit, int64_t clock, int optional);

void     hce_dsp_reset(void);
void     hce_output_step(int64_t clock);
void     hce_hist_fill(int input, int64_t word);
int      hce_trig(int index);
void     hce_sincos(uint32_t phase, int32_t *cosine, int32_t *sine);
int      hce_farrow_taps(void);
int      hce_farrow_order(void);

void     hce_noise_reset(void);
void     hce_noise_reseed(int output, int64_t clock);
void     hce_noise_level(int output, int64_t clock, uint32_t level);
void     hce_noise_clock(int output, int64_t clock, int32_t nu_i[HCE_LANES], int32_t nu_q[HCE_LANES]);
void     hce_noise_seed(struct hce_noise_gen *gen, int output, const uint32_t seed[4]);
uint64_t hce_noise_next(struct hce_noise_gen *gen);
uint32_t hce_noise_magnitude(uint64_t z);
int32_t  hce_noise_scale(uint64_t z, uint32_t level);

void     hce_sync(int64_t clock);

#endif
