/* ============================================================================
 * hce_model_tap.c  Tap state evolution and commits per clock
 * ============================================================================ */
#include <string.h>
#include "hce_model_priv.h"

/* ----------------------------------------------------------------------------
 * Arithmetic helpers
 * ---------------------------------------------------------------------------- */

int64_t hce_clampd(int64_t value, int *outside)
{
    if (value < 0) {
        *outside = 1;
        return 0;
    }
    if (value > HCE_DMAX) {
        *outside = 1;
        return HCE_DMAX;
    }
    return value;
}

static int32_t as_signed(uint32_t value)
{
    return value < 0x80000000u ? (int32_t)value : (int32_t)(value - 0x80000000u) - INT32_MAX - 1;
}

static uint32_t accumulator_at(const struct hce_tap *tap, int component, int64_t sample)
{
    int64_t elapsed = sample - tap->ramp_start;

    if (elapsed < (int64_t)tap->ramp_length)
        return tap->gain_start[component]
             + (uint32_t)(uint64_t)(elapsed * (int64_t)tap->step[component]);
    return (uint32_t)tap->target[component] << 16;
}

int16_t hce_gain_at(const struct hce_tap *tap, int component, int64_t sample)
{
    return (int16_t)(as_signed(accumulator_at(tap, component, sample)) >> 16);
}

void hce_tap_reset(struct hce_tap *tap)
{
    memset(tap, 0, sizeof *tap);
}

/* ----------------------------------------------------------------------------
 * Loading one record at one lane
 * ---------------------------------------------------------------------------- */

struct segment {
    int64_t  delay;
    int      lane;
    int32_t  rate;
    uint32_t phase;
    int32_t  freq;
};

static void load_record(struct hce_tap *tap, struct segment *seg, const struct hce_record *record,
                        int lane, int64_t sample, int *clamp, int *clamp_maybe)
{
    uint32_t control = record->word[HCE_W_CONTROL];
    int64_t  reach = seg->delay + (int64_t)(lane - seg->lane) * seg->rate;
    uint32_t turn = seg->phase + (uint32_t)(lane - seg->lane) * (uint32_t)seg->freq;
    int      outside = 0;
    int      c;

    /* Base delay. The unused sum of a delay load may still be checked by the
     * design, so its clamp is only possible, never required. */
    if (control & HCE_C_LD_DELAY) {
        hce_clampd(reach, &outside);
        if (outside)
            *clamp_maybe = 1;
        seg->delay = (int64_t)record->word[HCE_W_DELAY_LO]
                   | ((int64_t)(record->word[HCE_W_DELAY_HI] & 0x1FFFFFu) << 32);
    } else {
        seg->delay = hce_clampd(reach, &outside);
        if (outside)
            *clamp = 1;
    }
    seg->lane = lane;
    if (control & HCE_C_LD_RATE)
        seg->rate = as_signed(record->word[HCE_W_RATE]);

    seg->phase = (control & HCE_C_LD_PHASE) ? record->word[HCE_W_PHASE] : turn;
    if (control & HCE_C_LD_FREQ)
        seg->freq = as_signed(record->word[HCE_W_FREQ]);

    /* Gain ramp restarts from the accumulator value at the commit sample */
    if (control & HCE_C_LD_GAIN) {
        uint32_t start[2];
        for (c = 0; c < 2; c++)
            start[c] = accumulator_at(tap, c, sample);
        for (c = 0; c < 2; c++) {
            tap->gain_start[c] = start[c];
            tap->target[c] = (int16_t)(record->word[HCE_W_GAIN] >> (16 * c));
        }
        tap->step[0] = as_signed(record->word[HCE_W_STEP_I]);
        tap->step[1] = as_signed(record->word[HCE_W_STEP_Q]);
        tap->ramp_length = record->word[HCE_W_RAMP] & 0xFFFFu;
        tap->ramp_start = sample;
    }

    if (control & HCE_C_LD_ENABLE)
        tap->enable = (control & HCE_C_ENABLE) != 0;

    if ((control & HCE_C_LD_OFFSET) && hce_md->build == HCE_MODEL_ARRAY) {
        uint32_t offset0 = record->word[HCE_W_OFFSET0] & 0xFFFFFu;
        uint32_t offset1 = record->word[HCE_W_OFFSET1] & 0xFFFFFu;
        tap->offset[0] = offset0 > HCE_OFFSET_MAX ? HCE_OFFSET_MAX : offset0;
        tap->offset[1] = offset1 > HCE_OFFSET_MAX ? HCE_OFFSET_MAX : offset1;
        tap->poffset[0] = (uint16_t)(record->word[HCE_W_POFFSET] & 0xFFFFu);
        tap->poffset[1] = (uint16_t)(record->word[HCE_W_POFFSET] >> 16);
    }
}

/* ----------------------------------------------------------------------------
 * One clock of every tap
 * ---------------------------------------------------------------------------- */

void hce_tap_step(int64_t clock)
{
    struct hce_clock *out = &hce_md->clock[clock & (HCE_CLOCK_RING - 1)];
    struct hce_commit *commit[4];
    int commits = 0;
    int t, k, i, o;

    hce_seq_clock(clock, commit, &commits);

    out->enabled = 0;
    for (t = 0; t < HCE_TAPS; t++) {
        struct hce_tap   *tap = &hce_md->tap[t];
        struct hce_lanes *lanes = &out->tap[t];
        struct segment    seg;
        int clamp = 0, clamp_maybe = 0, outside;
        int loaded = 0;

        seg.delay = tap->delay;
        seg.lane = 0;
        seg.rate = tap->rate;
        seg.phase = tap->phase;
        seg.freq = tap->freq;

        for (k = 0; k < HCE_LANES; k++) {
            int64_t sample = 4 * clock + k;

            for (i = 0; i < commits; i++)
                if (commit[i]->time == (uint64_t)sample && (commit[i]->mask >> t & 1u)) {
                    load_record(tap, &seg, &commit[i]->record[t], k, sample, &clamp, &clamp_maybe);
                    loaded = 1;
                }

            outside = 0;
            lanes->delay[k] = hce_clampd(seg.delay + (int64_t)(k - seg.lane) * seg.rate, &outside);
            if (outside)
                clamp = 1;
            lanes->phase[k] = seg.phase + (uint32_t)(k - seg.lane) * (uint32_t)seg.freq;
            lanes->gain_i[k] = hce_gain_at(tap, 0, sample);
            lanes->gain_q[k] = hce_gain_at(tap, 1, sample);
            lanes->enable[k] = (uint8_t)tap->enable;
            for (o = 0; o < HCE_OUTPUTS; o++) {
                lanes->offset[o][k] = tap->offset[o];
                lanes->poffset[o][k] = tap->poffset[o];
            }
            if (tap->enable)
                out->enabled |= 1u << t;
        }

        /* Old-state sums a commit made unused may still be checked */
        if (loaded) {
            for (k = 1; k <= HCE_LANES; k++) {
                outside = 0;
                hce_clampd(tap->delay + (int64_t)k * tap->rate, &outside);
                if (outside)
                    clamp_maybe = 1;
            }
        }

        outside = 0;
        tap->delay = hce_clampd(seg.delay + (int64_t)(HCE_LANES - seg.lane) * seg.rate, &outside);
        if (outside)
            clamp = 1;
        tap->rate = seg.rate;
        tap->phase = seg.phase + (uint32_t)(HCE_LANES - seg.lane) * (uint32_t)seg.freq;
        tap->freq = seg.freq;

        if (clamp || clamp_maybe) {
            int64_t late = clock + HCE_WINDOW_CLAMP;
            hce_flag_event(&hce_md->clamp[t], HCE_POS_EVENT(clock), HCE_POS_EVENT(late), !clamp);
            hce_status_event(HCE_ST_CLAMP, clock, late, !clamp);
        }
    }

    hce_seq_after_clock(clock);
}
