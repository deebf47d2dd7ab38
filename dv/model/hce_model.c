/* ============================================================================
 * hce_model.c  Reference model calls and register map
 * ============================================================================ */
#include <stdlib.h>
#include <string.h>
#include "hce_model_priv.h"

static struct hce_model model_storage;
struct hce_model *hce_md = &model_storage;
int hce_playback_built;
static int model_ready;

/* Flags and levels are kept exact this many clocks back, which covers the
 * interrupt lag */
#define PRUNE_BACK      8
#define ADC_LAG_MAX     2048
#define NO_CLOCK        INT64_MIN

/* ----------------------------------------------------------------------------
 * Register addresses
 * ---------------------------------------------------------------------------- */
#define REG_ID          0x0000
#define REG_CONFIG      0x0004
#define REG_LATENCY     0x0008
#define REG_COMMIT_LEAD 0x000C
#define REG_S_MIN       0x0010
#define REG_STATUS      0x0020
#define REG_IRQ_EN      0x0024
#define REG_CLAMP       0x0028
#define REG_COUNT_LO    0x0030
#define REG_COUNT_HI    0x0034
#define REG_TRIG_LO     0x0038
#define REG_TRIG_HI     0x003C
#define REG_OUT_BASE    0x0100
#define REG_OUT_STRIDE  0x0040
#define REG_COMMIT_LO   0x0200
#define REG_COMMIT_HI   0x0204
#define REG_COMMIT_CTRL 0x0208
#define REG_SEQ_STATE   0x020C
#define REG_PLAY_CTRL   0x0300
#define REG_BANK0_ARM   0x0304
#define REG_BANK1_ARM   0x0308
#define REG_START_LO    0x0310
#define REG_START_HI    0x0314
#define REG_STAGE_BASE  0x1000
#define REG_STAGE_END   0x12FF
#define REG_SCEN_BASE   0x4000
#define REG_SCEN_END    0x7FFF

#define OUT_CTRL        0x00
#define OUT_ATTEN       0x04
#define OUT_NOISE_LEVEL 0x08
#define OUT_NOISE_CTRL  0x0C
#define OUT_SEED0       0x10
#define OUT_SEED3       0x1C
#define OUT_SAT_I       0x20
#define OUT_SAT_Q       0x24
#define OUT_SAT_CLEAR   0x28

#define ACCESS_NONE     0
#define ACCESS_RO       1
#define ACCESS_RW       2
#define ACCESS_W1C      3
#define ACCESS_WT       4

/* Writable bits of each record word, the others are reserved */
static const uint32_t record_bits[HCE_REC_WORDS] = {
    0xC00F017Fu, 0xFFFFFFFFu, 0x001FFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0x0000FFFFu, 0x000FFFFFu, 0x000FFFFFu,
    0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
};

static int access_of(int addr, int *playback)
{
    *playback = 0;

    if (addr >= REG_STAGE_BASE && addr <= REG_STAGE_END)
        return ACCESS_RW;
    if (addr >= REG_SCEN_BASE && addr <= REG_SCEN_END) {
        *playback = 1;
        return ACCESS_RW;
    }
    if (addr >= REG_OUT_BASE && addr < REG_OUT_BASE + HCE_OUTPUTS * REG_OUT_STRIDE) {
        switch ((addr - REG_OUT_BASE) % REG_OUT_STRIDE) {
        case OUT_CTRL: case OUT_ATTEN: case OUT_NOISE_LEVEL:
        case OUT_SEED0: case OUT_SEED0 + 4: case OUT_SEED0 + 8: case OUT_SEED3:
            return ACCESS_RW;
        case OUT_NOISE_CTRL: case OUT_SAT_CLEAR:
            return ACCESS_WT;
        case OUT_SAT_I: case OUT_SAT_Q:
            return ACCESS_RO;
        default:
            return ACCESS_NONE;
        }
    }

    switch (addr) {
    case REG_ID: case REG_CONFIG: case REG_LATENCY: case REG_COMMIT_LEAD: case REG_S_MIN:
    case REG_COUNT_LO: case REG_COUNT_HI: case REG_TRIG_LO: case REG_TRIG_HI:
    case REG_SEQ_STATE:
        return ACCESS_RO;
    case REG_STATUS: case REG_CLAMP:
        return ACCESS_W1C;
    case REG_IRQ_EN: case REG_COMMIT_LO: case REG_COMMIT_HI:
        return ACCESS_RW;
    case REG_COMMIT_CTRL:
        return ACCESS_WT;
    case REG_PLAY_CTRL: case REG_BANK0_ARM: case REG_BANK1_ARM:
        *playback = 1;
        return ACCESS_WT;
    case REG_START_LO: case REG_START_HI:
        *playback = 1;
        return ACCESS_RO;
    default:
        return ACCESS_NONE;
    }
}

/* ----------------------------------------------------------------------------
 * Reset and time keeping
 * ---------------------------------------------------------------------------- */

static void model_reset(int build)
{
    struct hce_model *md = hce_md;
    int i;

    for (i = 0; i < HCE_STATUS_BITS; i++)
        hce_flag_free(&md->status[i]);
    for (i = 0; i < HCE_TAPS; i++)
        hce_flag_free(&md->clamp[i]);

    memset(md, 0, sizeof *md);
    md->build = build == HCE_MODEL_ARRAY ? HCE_MODEL_ARRAY : HCE_MODEL_DUPLEX;
    md->now = 0;

    for (i = 0; i < HCE_STATUS_BITS; i++)
        hce_flag_init(&md->status[i]);
    for (i = 0; i < HCE_TAPS; i++) {
        hce_flag_init(&md->clamp[i]);
        hce_tap_reset(&md->tap[i]);
    }

    hce_level_init(&md->pending_level, 0);
    hce_level_init(&md->armed_level, 0);
    hce_level_init(&md->running_level, 0);
    hce_level_init(&md->trig_level, 0);
    hce_level_init(&md->start_level, 0);
    for (i = 0; i < 2; i++) {
        hce_level_init(&md->owned_level[i], 0);
        hce_level_init(&md->playing_level[i], 0);
    }

    for (i = 0; i < HCE_OUTPUTS; i++) {
        md->out[i].atten = 0x8000u;
        md->out[i].att = 0x8000u;
    }

    md->irq_en_clock[0] = NO_CLOCK;
    md->irq_en_value[0] = 0;
    md->irq_en_count = 1;

    hce_seq_reset();
    hce_dsp_reset();
    hce_noise_reset();
    md->write_decided = 1;
    model_ready = 1;
}

static void ensure_ready(void)
{
    if (!model_ready)
        model_reset(HCE_MODEL_DUPLEX);
}

void hce_sync(int64_t clock)
{
    struct hce_model *md = hce_md;
    int64_t prune;
    int i;

    if (clock < md->now)
        clock = md->now;
    md->now = clock;

    /* Outputs follow the taps so that saturations of words launched up to
     * four clocks ahead are known to a read at this clock. */
    while (md->tap_clock <= clock) {
        hce_tap_step(md->tap_clock);
        md->tap_clock++;
        while (md->out_clock <= md->tap_clock - 1 + HCE_WINDOW_SAT - HCE_LATENCY) {
            hce_output_step(md->out_clock);
            md->out_clock++;
        }
    }

    prune = clock - PRUNE_BACK;
    for (i = 0; i < HCE_STATUS_BITS; i++)
        hce_flag_prune(&md->status[i], HCE_POS_EVENT(prune));
    for (i = 0; i < HCE_TAPS; i++)
        hce_flag_prune(&md->clamp[i], HCE_POS_EVENT(prune));
    hce_level_prune(&md->pending_level, prune);
    hce_level_prune(&md->armed_level, prune);
    hce_level_prune(&md->running_level, prune);
    hce_level_prune(&md->trig_level, prune);
    hce_level_prune(&md->start_level, prune);
    for (i = 0; i < 2; i++) {
        hce_level_prune(&md->owned_level[i], prune);
        hce_level_prune(&md->playing_level[i], prune);
    }
}

/* ----------------------------------------------------------------------------
 * Flag events
 * ---------------------------------------------------------------------------- */

/* Event of output clocks early to late */
void hce_status_event(int bit, int64_t early, int64_t late, int optional)
{
    hce_flag_event(&hce_md->status[bit], HCE_POS_EVENT(early), HCE_POS_EVENT(late), optional);
}

/* Refusal flag of the write accepted at clock k, set at E(k) */
void hce_write_event(int bit, int64_t clock, int optional)
{
    hce_flag_event(&hce_md->status[bit], HCE_POS_WRITE(clock), HCE_POS_WRITE(clock), optional);
}

/* ----------------------------------------------------------------------------
 * Saturation counters
 * ---------------------------------------------------------------------------- */

static int64_t sat_cum(const struct hce_output *out, int component, int64_t launch)
{
    int64_t clock = launch - HCE_LATENCY;

    if (clock < 0 || hce_md->out_clock == 0)
        return 0;
    if (clock >= hce_md->out_clock)
        clock = hce_md->out_clock - 1;
    return out->sat_cum[clock & (HCE_CLOCK_RING - 1)][component];
}

static void sat_clear(int output, int64_t clock)
{
    struct hce_output *out = &hce_md->out[output];
    struct hce_sat_clear *clear;
    int64_t acts = clock + HCE_SAT_CLEAR_DELAY;
    int c;

    if (out->clear_count == HCE_CLEAR_RING) {
        memmove(out->clear, out->clear + 1, (HCE_CLEAR_RING - 1) * sizeof out->clear[0]);
        out->clear_count--;
    }
    clear = &out->clear[out->clear_count++];
    clear->clock = acts;
    for (c = 0; c < 2; c++) {
        clear->below[c] = sat_cum(out, c, acts - HCE_SAT_CLEAR_SPREAD - 1);
        clear->above[c] = sat_cum(out, c, acts + HCE_SAT_CLEAR_SPREAD);
    }
}

static uint32_t common_mask(uint64_t low, uint64_t high)
{
    uint64_t differ = low ^ high;
    uint32_t mask = 0xFFFFFFFFu;

    while (differ) {
        mask <<= 1;
        differ >>= 1;
    }
    return mask;
}

static uint32_t sat_read(int output, int component, int64_t clock, uint32_t *mask)
{
    const struct hce_output *out = &hce_md->out[output];
    const struct hce_sat_clear *clear = NULL;
    int64_t low, high;
    int i;

    for (i = 0; i < out->clear_count; i++)
        if (out->clear[i].clock <= clock)
            clear = &out->clear[i];

    if (clear) {
        int64_t counted = clock - HCE_WINDOW_SAT;
        low = counted > clear->clock + HCE_SAT_CLEAR_SPREAD
            ? sat_cum(out, component, counted) - clear->above[component] : 0;
        high = sat_cum(out, component, clock + HCE_WINDOW_SAT) - clear->below[component];
    } else {
        low = sat_cum(out, component, clock - HCE_WINDOW_SAT);
        high = sat_cum(out, component, clock + HCE_WINDOW_SAT);
    }
    if (low < 0)
        low = 0;
    if (low > 0xFFFFFFFFLL)
        low = 0xFFFFFFFFLL;
    if (high > 0xFFFFFFFFLL)
        high = 0xFFFFFFFFLL;

    *mask = common_mask((uint64_t)low, (uint64_t)high);
    return (uint32_t)low;
}

/* ----------------------------------------------------------------------------
 * Writes
 * ---------------------------------------------------------------------------- */

static int playback_active(void)
{
    return hce_md->seq.state != HCE_PLAY_IDLE;
}

static int refuse(int bit, int64_t clock)
{
    hce_write_event(bit, clock, 0);
    return HCE_MODEL_SLVERR;
}

static int write_commit_ctrl(int64_t clock, uint32_t data)
{
    struct hce_model *md = hce_md;
    uint64_t lead = 4 * (uint64_t)clock + HCE_COMMIT_LEAD;
    uint64_t time = (uint64_t)md->commit_hi << 32 | md->commit_lo;
    int t;

    if (data & 0x80000000u) {
        if (md->pending && md->host.time >= lead) {
            md->pending = 0;
            hce_level_set(&md->pending_level, clock, clock, 0);
        }
        return HCE_MODEL_OKAY;
    }

    if (playback_active())
        return refuse(HCE_ST_PROG_ERR, clock);
    if (md->pending)
        return refuse(HCE_ST_BUSY, clock);
    if (time < lead)
        return refuse(HCE_ST_LATE, clock);

    md->pending = 1;
    md->host.time = time;
    md->host.mask = data & HCE_TAP_MASK;
    for (t = 0; t < HCE_TAPS; t++)
        md->host.record[t] = md->staging[t];
    hce_level_set(&md->pending_level, clock, clock, 1);
    return HCE_MODEL_OKAY;
}

static int write_play_ctrl(int64_t clock, uint32_t data)
{
    struct hce_model *md = hce_md;
    struct hce_sequencer *sq = &md->seq;

    if (data & 4u) {
        hce_seq_stop(clock);
        return HCE_MODEL_OKAY;
    }
    if (!(data & 3u))
        return HCE_MODEL_OKAY;

    if (playback_active() || !sq->owned[0])
        return refuse(HCE_ST_PROG_ERR, clock);
    if (md->pending)
        return refuse(HCE_ST_BUSY, clock);

    memset(md->staging, 0, sizeof md->staging);
    if (data & 1u) {
        hce_seq_start(clock, 4 * (uint64_t)clock);
    } else {
        sq->state = HCE_PLAY_ARMED;
        hce_level_set(&md->armed_level, clock, clock, 1);
    }
    return HCE_MODEL_OKAY;
}

static int write_bank_arm(int64_t clock, int bank, uint32_t data)
{
    struct hce_model *md = hce_md;
    struct hce_sequencer *sq = &md->seq;
    uint32_t count = data & 0xFFu;
    int last;

    if (sq->owned[bank] || count == 0 || count > HCE_BANK_RECORDS)
        return refuse(HCE_ST_PROG_ERR, clock);

    last = bank * HCE_BANK_RECORDS + (int)count - 1;
    if (!(md->ram_known[last] & 1u))
        md->write_decided = 0;
    if (!(md->ram[last].word[HCE_W_CONTROL] & HCE_C_LAST_GROUP))
        return refuse(HCE_ST_PROG_ERR, clock);

    sq->owned[bank] = 1;
    sq->count[bank] = (int)count;
    sq->arm_clock[bank] = clock;
    hce_level_set(&md->owned_level[bank], clock, clock, 1);
    return HCE_MODEL_OKAY;
}

static int write_output(int64_t clock, int output, int offset, uint32_t data)
{
    struct hce_output *out = &hce_md->out[output];
    struct hce_setting *set;
    uint32_t mantissa, exponent;

    switch (offset) {
    case OUT_CTRL:
    case OUT_ATTEN:
        if (out->setting_tail - out->setting_head == HCE_SETTING_RING)
            abort();
        set = &out->setting[out->setting_tail & (HCE_SETTING_RING - 1)];
        set->launch = clock + HCE_LAT_SETTING;
        set->kind = offset == OUT_CTRL ? HCE_SET_FORMAT : HCE_SET_ATTEN;
        set->value = offset == OUT_CTRL ? data & 1u : data & 0xFFFFu;
        out->setting_tail++;
        if (offset == OUT_CTRL)
            out->out_ctrl = data & 1u;
        else
            out->atten = data & 0xFFFFu;
        return HCE_MODEL_OKAY;

    case OUT_NOISE_LEVEL:
        /* Deviation is mantissa * 2^(exponent - 12), refused below 3.0 */
        mantissa = data & 0xFFFFu;
        exponent = data >> 16 & 0xFu;
        if (mantissa != 0 && ((uint64_t)mantissa << exponent) < (UINT64_C(3) << 12))
            return refuse(HCE_ST_PROG_ERR, clock);
        out->noise_level = data & 0xFFFFFu;
        hce_noise_level(output, clock, out->noise_level);
        return HCE_MODEL_OKAY;

    case OUT_SAT_CLEAR:
        if (data & 1u)
            sat_clear(output, clock);
        return HCE_MODEL_OKAY;

    case OUT_NOISE_CTRL:
        if (data & 1u)
            hce_noise_reseed(output, clock);
        return HCE_MODEL_OKAY;

    default:
        out->seed[(offset - OUT_SEED0) / 4] = data;
        return HCE_MODEL_OKAY;
    }
}

static int write_register(int64_t clock, int addr, uint32_t data)
{
    struct hce_model *md = hce_md;
    int i;

    if (addr >= REG_STAGE_BASE && addr <= REG_STAGE_END) {
        int tap = (addr - REG_STAGE_BASE) / 64;
        int word = (addr - REG_STAGE_BASE) % 64 / 4;
        if (hce_playback_built && playback_active())
            return refuse(HCE_ST_PROG_ERR, clock);
        md->staging[tap].word[word] = data & record_bits[word];
        return HCE_MODEL_OKAY;
    }

    if (addr >= REG_SCEN_BASE && addr <= REG_SCEN_END) {
        int record = (addr - REG_SCEN_BASE) / 64;
        int word = (addr - REG_SCEN_BASE) % 64 / 4;
        int bank = record / HCE_BANK_RECORDS;
        if (md->seq.owned[bank])
            return refuse(HCE_ST_PROG_ERR, clock);
        md->ram[record].word[word] = data & record_bits[word];
        md->ram_known[record] |= (uint16_t)(1u << word);
        return HCE_MODEL_OKAY;
    }

    if (addr >= REG_OUT_BASE && addr < REG_OUT_BASE + HCE_OUTPUTS * REG_OUT_STRIDE)
        return write_output(clock, (addr - REG_OUT_BASE) / REG_OUT_STRIDE,
                            (addr - REG_OUT_BASE) % REG_OUT_STRIDE, data);

    switch (addr) {
    case REG_STATUS:
        for (i = 0; i < HCE_STATUS_BITS; i++)
            if (data >> i & 1u)
                hce_flag_clear(&md->status[i], HCE_POS_WRITE(clock));
        return HCE_MODEL_OKAY;

    case REG_CLAMP:
        for (i = 0; i < HCE_TAPS; i++)
            if (data >> i & 1u)
                hce_flag_clear(&md->clamp[i], HCE_POS_WRITE(clock));
        return HCE_MODEL_OKAY;

    case REG_IRQ_EN:
        /* Keep enough history for the interrupt window */
        if (md->irq_en_count == HCE_CLEAR_RING) {
            memmove(md->irq_en_clock, md->irq_en_clock + 1, (HCE_CLEAR_RING - 1) * sizeof md->irq_en_clock[0]);
            memmove(md->irq_en_value, md->irq_en_value + 1, (HCE_CLEAR_RING - 1) * sizeof md->irq_en_value[0]);
            md->irq_en_count--;
        }
        md->irq_en = data & HCE_STATUS_MASK;
        md->irq_en_clock[md->irq_en_count] = clock;
        md->irq_en_value[md->irq_en_count] = md->irq_en;
        md->irq_en_count++;
        return HCE_MODEL_OKAY;

    case REG_COMMIT_LO:
        md->commit_lo = data;
        return HCE_MODEL_OKAY;
    case REG_COMMIT_HI:
        md->commit_hi = data;
        return HCE_MODEL_OKAY;
    case REG_COMMIT_CTRL:
        return write_commit_ctrl(clock, data);
    case REG_PLAY_CTRL:
        return write_play_ctrl(clock, data);
    case REG_BANK0_ARM:
        return write_bank_arm(clock, 0, data);
    case REG_BANK1_ARM:
        return write_bank_arm(clock, 1, data);
    default:
        return HCE_MODEL_SLVERR;
    }
}

/* Commands held back after a stop: host commit, start or arm, bank arming,
 * staging and scenario RAM writes */
static int command_write(int addr, uint32_t data)
{
    if (addr == REG_COMMIT_CTRL)
        return !(data & 0x80000000u);
    if (addr == REG_PLAY_CTRL)
        return (data & 3u) && !(data & 4u);
    return addr == REG_BANK0_ARM || addr == REG_BANK1_ARM
        || (addr >= REG_STAGE_BASE && addr <= REG_STAGE_END)
        || (addr >= REG_SCEN_BASE && addr <= REG_SCEN_END);
}

int hce_model_write(long long k, int addr, int data, int strb)
{
    int access, playback;

    ensure_ready();
    hce_sync(k);
    hce_md->write_decided = 1;

    addr &= 0x7FFC;
    access = access_of(addr, &playback);
    if (access == ACCESS_NONE)
        return HCE_MODEL_SLVERR;

    /* The hold after a stop comes ahead of every other refusal but a partial
     * strobe, which sets no flag */
    if (hce_playback_built && (strb & 0xF) == 0xF && hce_seq_busy(k)
        && command_write(addr, (uint32_t)data))
        return refuse(HCE_ST_BUSY, k);

    /* Before playback is built its addresses answer as a programming error.
     * With a partial strobe either refusal may be reported first. */
    if (playback && !hce_playback_built) {
        hce_write_event(HCE_ST_PROG_ERR, k, (strb & 0xF) != 0xF);
        return HCE_MODEL_SLVERR;
    }
    if ((strb & 0xF) != 0xF || access == ACCESS_RO)
        return HCE_MODEL_SLVERR;

    return write_register(k, addr, (uint32_t)data);
}

/* ----------------------------------------------------------------------------
 * Reads
 * ---------------------------------------------------------------------------- */

static uint32_t flag_bits(const struct hce_flag *flags, int count, int64_t clock, uint32_t *mask)
{
    uint32_t value = 0;
    int i;

    *mask = 0xFFFFFFFFu;
    for (i = 0; i < count; i++) {
        int state = hce_flag_state(&flags[i], HCE_POS_READ(clock));
        if (state != HCE_NO)
            value |= 1u << i;
        if (state == HCE_MAYBE)
            *mask &= ~(1u << i);
    }
    return value;
}

static uint32_t level_bit(const struct hce_level *level, int64_t clock, int bit, uint32_t *mask)
{
    uint64_t level_mask;
    uint64_t value = hce_level_value(level, clock, &level_mask);

    if (!(level_mask & 1u))
        *mask &= ~(1u << bit);
    return (uint32_t)(value & 1u) << bit;
}

static uint32_t seq_state(int64_t clock, uint32_t *mask)
{
    struct hce_model *md = hce_md;
    uint32_t value = 0;
    int b;

    *mask = 0xFFFFFFFFu;
    value |= level_bit(&md->pending_level, clock, 0, mask);
    value |= level_bit(&md->armed_level, clock, 1, mask);
    value |= level_bit(&md->running_level, clock, 2, mask);

    for (b = 0; b < 2; b++) {
        uint64_t owned_mask;
        uint64_t owned = hce_level_value(&md->owned_level[b], clock, &owned_mask) & 1u;

        value |= (uint32_t)owned << (4 + b);
        if (!(owned_mask & 1u))
            *mask &= ~(1u << (4 + b));
    }
    return value;
}

static uint32_t level_word(const struct hce_level *level, int64_t clock, int high, uint32_t *mask)
{
    uint64_t level_mask;
    uint64_t value = hce_level_value(level, clock, &level_mask);

    *mask = (uint32_t)(high ? level_mask >> 32 : level_mask);
    return (uint32_t)(high ? value >> 32 : value);
}

static uint32_t read_output(int64_t clock, int output, int offset, uint32_t *mask)
{
    const struct hce_output *out = &hce_md->out[output];

    *mask = 0xFFFFFFFFu;
    switch (offset) {
    case OUT_CTRL:
        return out->out_ctrl;
    case OUT_ATTEN:
        return out->atten;
    case OUT_NOISE_LEVEL:
        return out->noise_level;
    case OUT_SAT_I:
        return sat_read(output, 0, clock, mask);
    case OUT_SAT_Q:
        return sat_read(output, 1, clock, mask);
    case OUT_NOISE_CTRL:
    case OUT_SAT_CLEAR:
        return 0;
    default:
        return out->seed[(offset - OUT_SEED0) / 4];
    }
}

static uint32_t read_register(int64_t clock, int addr, uint32_t *mask)
{
    struct hce_model *md = hce_md;
    uint64_t count = 4 * (uint64_t)clock;

    *mask = 0xFFFFFFFFu;

    /* Staging reads are undefined while the sequencer owns the set and in
     * the hold after a stop */
    if (addr >= REG_STAGE_BASE && addr <= REG_STAGE_END) {
        if (md->seq.state != HCE_PLAY_IDLE || hce_seq_busy(clock))
            *mask = 0;
        return md->staging[(addr - REG_STAGE_BASE) / 64].word[(addr - REG_STAGE_BASE) % 64 / 4];
    }

    if (addr >= REG_SCEN_BASE && addr <= REG_SCEN_END) {
        int record = (addr - REG_SCEN_BASE) / 64;
        int word = (addr - REG_SCEN_BASE) % 64 / 4;
        if (!(md->ram_known[record] >> word & 1u))
            *mask = 0;
        return md->ram[record].word[word];
    }

    if (addr >= REG_OUT_BASE && addr < REG_OUT_BASE + HCE_OUTPUTS * REG_OUT_STRIDE)
        return read_output(clock, (addr - REG_OUT_BASE) / REG_OUT_STRIDE,
                           (addr - REG_OUT_BASE) % REG_OUT_STRIDE, mask);

    switch (addr) {
    case REG_ID:
        return HCE_ID_VALUE;
    case REG_CONFIG:
        return (uint32_t)md->build | (uint32_t)HCE_TAPS << 8
             | (uint32_t)hce_farrow_taps() << 16 | (uint32_t)hce_farrow_order() << 24;
    case REG_LATENCY:
        return HCE_LATENCY;
    case REG_COMMIT_LEAD:
        return HCE_COMMIT_LEAD;
    case REG_S_MIN:
        return HCE_S_MIN;
    case REG_STATUS:
        return flag_bits(md->status, HCE_STATUS_BITS, clock, mask);
    case REG_IRQ_EN:
        return md->irq_en;
    case REG_CLAMP:
        return flag_bits(md->clamp, HCE_TAPS, clock, mask);
    case REG_COUNT_LO:
        md->count_shadow = (uint32_t)(count >> 32);
        return (uint32_t)count;
    case REG_COUNT_HI:
        return md->count_shadow;
    case REG_TRIG_LO:
        return level_word(&md->trig_level, clock, 0, mask);
    case REG_TRIG_HI:
        return level_word(&md->trig_level, clock, 1, mask);
    case REG_COMMIT_LO:
        return md->commit_lo;
    case REG_COMMIT_HI:
        return md->commit_hi;
    case REG_SEQ_STATE:
        return seq_state(clock, mask);
    case REG_START_LO:
        return level_word(&md->start_level, clock, 0, mask);
    case REG_START_HI:
        return level_word(&md->start_level, clock, 1, mask);
    default:
        return 0;
    }
}

int hce_model_read(long long k, int addr, int *data, int *mask)
{
    uint32_t value = 0, decided = 0xFFFFFFFFu;
    int access, playback;

    ensure_ready();
    hce_sync(k);

    addr &= 0x7FFC;
    access = access_of(addr, &playback);
    *data = 0;
    *mask = -1;
    if (access == ACCESS_NONE)
        return HCE_MODEL_SLVERR;

    /* Whether the interim design flags a refused read is not defined */
    if (playback && !hce_playback_built) {
        hce_status_event(HCE_ST_PROG_ERR, k, k + 1, 1);
        return HCE_MODEL_SLVERR;
    }

    value = read_register(k, addr, &decided);
    *data = (int)(value & decided);
    *mask = (int)decided;
    return HCE_MODEL_OKAY;
}

/* ----------------------------------------------------------------------------
 * Samples, trigger, interrupt and DAC words
 * ---------------------------------------------------------------------------- */

static int16_t adc_lane(int value)
{
    return (int16_t)(((value & 0xFFF) ^ 0x800) - 0x800);
}

void hce_model_reset(int build)
{
    model_reset(build);
}

void hce_model_adc(int input, long long m,
                   int i0, int i1, int i2, int i3,
                   int q0, int q1, int q2, int q3)
{
    struct hce_model *md = hce_md;
    int lane_i[HCE_LANES] = { i0, i1, i2, i3 };
    int lane_q[HCE_LANES] = { q0, q1, q2, q3 };
    int k;

    ensure_ready();
    if (input < 0 || input >= HCE_INPUTS || m < 0)
        return;

    /* Keep the history ring ahead of the oldest sample the outputs need */
    if (m - md->out_clock > ADC_LAG_MAX)
        hce_sync(m - 1);

    if (m > 0)
        hce_hist_fill(input, m - 1);
    for (k = 0; k < HCE_LANES; k++) {
        int slot = (int)((4 * m + k) & (HCE_HIST_SAMPLES - 1));
        md->hist_i[input][slot] = adc_lane(lane_i[k]);
        md->hist_q[input][slot] = adc_lane(lane_q[k]);
    }
    if (md->hist_words[input] <= m)
        md->hist_words[input] = m + 1;
}

void hce_model_trigger(long long k)
{
    struct hce_model *md = hce_md;
    int64_t late = k + HCE_WINDOW_TRIGGER;

    ensure_ready();
    hce_sync(k);
    hce_status_event(HCE_ST_TRIG, k, late, 0);
    hce_level_set(&md->trig_level, k, late, 4 * (uint64_t)k);
    hce_seq_arm_trigger(k);
}

static uint32_t irq_enable_at(int64_t clock)
{
    struct hce_model *md = hce_md;
    uint32_t value = md->irq_en_value[0];
    int i;

    for (i = 0; i < md->irq_en_count; i++)
        if (md->irq_en_clock[i] <= clock)
            value = md->irq_en_value[i];
    return value;
}

/* The line in clock k shows the events of output clocks up to k - 4, the
 * flags set or cleared by writes accepted up to k - 5 and the enable written
 * up to k - 2. The write accepted at k - 4 acts only on the events of its own
 * output clock, which no read sees. */
int hce_model_irq(long long k)
{
    struct hce_model *md = hce_md;
    int64_t enabled_at = k - HCE_IRQ_ENABLE_LAG;
    uint32_t enable = enabled_at < 0 ? 0 : irq_enable_at(enabled_at);
    int any_yes = 0, any_maybe = 0;
    int b;

    ensure_ready();
    hce_sync(k);

    for (b = 0; b < HCE_STATUS_BITS; b++) {
        int state;
        if (!(enable >> b & 1u))
            continue;
        state = hce_flag_line(&md->status[b], k - HCE_IRQ_READ_LAG);
        any_yes |= state == HCE_YES;
        any_maybe |= state == HCE_MAYBE;
    }
    if (any_yes)
        return 1;
    if (any_maybe)
        return -1;
    return 0;
}

int hce_model_dac(int output, long long m,
                  int *i0, int *i1, int *i2, int *i3,
                  int *q0, int *q1, int *q2, int *q3)
{
    struct hce_model *md = hce_md;
    int *lane_i[HCE_LANES] = { i0, i1, i2, i3 };
    int *lane_q[HCE_LANES] = { q0, q1, q2, q3 };
    const struct hce_output *out;
    int slot, k;

    ensure_ready();
    if (output < 0 || output >= HCE_OUTPUTS)
        return -1;

    if (m < 0) {
        for (k = 0; k < HCE_LANES; k++) {
            *lane_i[k] = 0;
            *lane_q[k] = 0;
        }
        return 0;
    }

    hce_sync(m + HCE_LATENCY);
    if (m >= md->out_clock || m < md->out_clock - HCE_CLOCK_RING)
        return -1;

    out = &md->out[output];
    slot = (int)(m & (HCE_CLOCK_RING - 1));
    for (k = 0; k < HCE_LANES; k++) {
        *lane_i[k] = out->code_i[slot][k];
        *lane_q[k] = out->code_q[slot][k];
    }
    return 0;
}

int hce_model_latency(void)
{
    return HCE_LATENCY;
}

/* ----------------------------------------------------------------------------
 * Additions to the call interface
 * ---------------------------------------------------------------------------- */

void hce_model_set_playback(int built)
{
    hce_playback_built = built != 0;
}

int hce_model_write_decided(void)
{
    return hce_md->write_decided;
}
