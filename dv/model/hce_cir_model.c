/* ============================================================================
 * hce_cir_model.c  CIR model timeline, runs and register map
 * ============================================================================ */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "hce_cir_model_priv.h"

/* Ring sizes, powers of two */
#define ADC_RING        16384
#define TRIGGER_RING    256
#define IRQ_RING        1024

#define NO_CLOCK        INT64_MIN

/* ----------------------------------------------------------------------------
 * Register addresses
 * ---------------------------------------------------------------------------- */
#define REG_ID          0x0000
#define REG_LEADS       0x0004
#define REG_DONE_FIXED  0x0008
#define REG_CTRL        0x0010
#define REG_STATE       0x0014
#define REG_STATUS      0x0020
#define REG_IRQ_EN      0x0024
#define REG_COUNT_LO    0x0030
#define REG_COUNT_HI    0x0034
#define REG_TRIG_LO     0x0038
#define REG_TRIG_HI     0x003C
#define REG_CODE_LEN    0x0040
#define REG_SPACING     0x0044
#define REG_SYMBOLS     0x0048
#define REG_NOISE_WIN   0x004C
#define REG_SEARCH      0x0050
#define REG_THRESH      0x0054
#define REG_START_LO    0x0058
#define REG_START_HI    0x005C
#define REG_CODE0       0x0060
#define REG_CODE7       0x007C
#define REG_RESULT      0x0080
#define REG_RESULT_LAST 0x00CC
#define REG_WINDOW      0x4000
#define REG_WINDOW_END  0x7FFF

/* Writable bits of the configuration registers */
#define MASK_CODE_LEN   0x0000007Fu
#define MASK_SPACING    0x0000001Fu
#define MASK_SYMBOLS    0x00001FFFu
#define MASK_NOISE_WIN  0x000F07FFu
#define MASK_SEARCH     0x000003FFu
#define MASK_THRESH     0x00FFFFFFu
#define MASK_CODE7      0x3FFFFFFFu

/* ----------------------------------------------------------------------------
 * State
 * ---------------------------------------------------------------------------- */
struct cir_run {
    int                   active;
    int                   mode;
    int64_t               start_clock;
    int                   t0_known;
    uint64_t              t0;
    int64_t               m0;
    int64_t               m_last;
    int64_t               detect;
    int64_t               done;
    struct hce_cir_params par;
};

struct cir_model {
    int64_t                now;

    /* Registers */
    int                    phase;
    int                    result_valid;
    uint32_t               status;
    uint32_t               irq_en;
    uint32_t               count_hi;
    uint64_t               trig_time;
    uint32_t               code_len;
    uint32_t               spacing;
    uint32_t               symbols;
    uint32_t               noise_win;
    uint32_t               search;
    uint32_t               thresh;
    uint32_t               start_lo;
    uint32_t               start_hi;
    uint32_t               code[8];

    /* Run and published results */
    struct cir_run         run;
    struct hce_cir_results result;
    int                    result_p;
    hce_cir_pair           acc[HCE_CIR_P_MAX];
    hce_cir_pair           cir[HCE_CIR_P_MAX];
    int                    acc_index;

    /* Input words not yet consumed */
    int64_t                adc_clock[ADC_RING];
    int16_t                adc_word[ADC_RING][8];

    /* Triggers not yet captured */
    int64_t                trigger[TRIGGER_RING];
    unsigned               trigger_head;
    unsigned               trigger_tail;

    /* Interrupt level after each recent clock */
    int64_t                irq_clock[IRQ_RING];
    uint8_t                irq_level[IRQ_RING];
};

static struct cir_model model_storage;
static struct cir_model *cm = &model_storage;
static int model_ready;

static void model_warn(const char *text, long long clock)
{
    fprintf(stderr, "hce_cir_model: %s (clock %lld)\n", text, clock);
}

/* ----------------------------------------------------------------------------
 * Reset
 * ---------------------------------------------------------------------------- */

void hce_cir_model_reset(void)
{
    int i;

    memset(cm, 0, sizeof *cm);
    cm->now = -1;
    cm->code_len = 1;
    cm->spacing = 16;
    cm->symbols = 1;
    cm->search = 1;
    cm->thresh = 0x00400300u;
    for (i = 0; i < ADC_RING; i++)
        cm->adc_clock[i] = NO_CLOCK;
    for (i = 0; i < IRQ_RING; i++)
        cm->irq_clock[i] = NO_CLOCK;
    model_ready = 1;
}

static void ensure_ready(void)
{
    if (!model_ready)
        hce_cir_model_reset();
}

/* ----------------------------------------------------------------------------
 * Interrupt history
 * ---------------------------------------------------------------------------- */

static int irq_now(void)
{
    return (cm->status & cm->irq_en) != 0;
}

static void irq_record(int64_t clock)
{
    cm->irq_clock[clock & (IRQ_RING - 1)] = clock;
    cm->irq_level[clock & (IRQ_RING - 1)] = (uint8_t)irq_now();
}

static void irq_fill(int64_t from, int64_t to)
{
    int64_t clock;

    if (to - from >= IRQ_RING)
        from = to - IRQ_RING + 1;
    for (clock = from; clock <= to; clock++)
        irq_record(clock);
}

/* ----------------------------------------------------------------------------
 * Runs
 * ---------------------------------------------------------------------------- */

static void run_timeline(struct cir_run *run, uint64_t t0)
{
    run->t0_known = 1;
    run->t0 = t0;
    run->m0 = (int64_t)(t0 / 4);
    run->m_last = run->m0 + (int64_t)run->par.n * run->par.p / 4 - 1;
    run->detect = run->m_last + hce_cir_detect_delay(&run->par);
    run->done = run->m_last + hce_cir_done_delay(&run->par);
}

static void take_params(struct hce_cir_params *par)
{
    int i;

    memset(par, 0, sizeof *par);
    par->k = (int)cm->code_len;
    par->s = (int)cm->spacing;
    par->p = 4 * par->k * par->s;
    par->n = (int)cm->symbols;
    par->ns = (int)(cm->noise_win & 0x7FFu);
    par->nl = (int)(cm->noise_win >> 16 & 0xFu);
    par->w = (int)cm->search;
    par->nf = cm->thresh & 0xFFFFu;
    par->pf = cm->thresh >> 16 & 0xFFu;

    for (i = 0; i < HCE_CIR_K_MAX; i++) {
        uint32_t entry = cm->code[i / 16] >> (2 * (i % 16)) & 3u;
        par->code[i] = !(entry & 1u) ? 0 : (entry & 2u) ? -1 : 1;
    }
}

static void accumulate(int64_t clock)
{
    struct cir_run *run = &cm->run;
    const int16_t *word;
    int lane;

    if (clock == run->m0) {
        memset(cm->acc, 0, sizeof cm->acc);
        cm->acc_index = 0;
    }

    if (cm->adc_clock[clock & (ADC_RING - 1)] != clock) {
        model_warn("ADC word of an accumulated clock not given, taken as zero", clock);
        word = NULL;
    } else {
        word = cm->adc_word[clock & (ADC_RING - 1)];
    }

    for (lane = 0; lane < 4; lane++) {
        if (word) {
            cm->acc[cm->acc_index][0] += word[lane];
            cm->acc[cm->acc_index][1] += word[4 + lane];
        }
        cm->acc_index++;
    }
    if (cm->acc_index == run->par.p)
        cm->acc_index = 0;
}

static void publish(void)
{
    struct cir_run *run = &cm->run;

    hce_cir_compute(&run->par, run->t0, cm->acc, cm->cir, &cm->result);
    cm->result_p = run->par.p;
    cm->result_valid = 1;
    cm->status |= 1u << HCE_CIR_ST_DONE;
}

static void capture_trigger(int64_t t)
{
    struct cir_run *run = &cm->run;

    cm->trig_time = 4 * (uint64_t)t;
    cm->status |= 1u << HCE_CIR_ST_TRIG;

    if (run->active && run->mode == HCE_CIR_START_TRIGGER && !run->t0_known &&
        t >= run->start_clock)
        run_timeline(run, 4 * (uint64_t)(t + HCE_CIR_L1));
}

/* ----------------------------------------------------------------------------
 * Events
 * ---------------------------------------------------------------------------- */

static int trigger_pending(void)
{
    return cm->trigger_head != cm->trigger_tail;
}

static int64_t next_event(void)
{
    struct cir_run *run = &cm->run;
    int64_t next = INT64_MAX;

    if (trigger_pending())
        next = cm->trigger[cm->trigger_head & (TRIGGER_RING - 1)] + 1;

    if (run->active && run->t0_known) {
        int64_t due = INT64_MAX;
        switch (cm->phase) {
        case HCE_CIR_ARMED:      due = run->m0;         break;
        case HCE_CIR_ACCUMULATE: due = cm->now + 1;     break;
        case HCE_CIR_CORRELATE:  due = run->detect;     break;
        case HCE_CIR_DETECT:     due = run->done;       break;
        default:                 break;
        }
        if (due < next)
            next = due;
    }
    return next <= cm->now ? cm->now + 1 : next;
}

/* Events of one clock in the specified order: phase changes, results,
 * trigger capture */
static void clock_events(int64_t clock)
{
    struct cir_run *run = &cm->run;

    if (run->active && run->t0_known) {
        if (cm->phase == HCE_CIR_ARMED && clock == run->m0)
            cm->phase = HCE_CIR_ACCUMULATE;
        else if (cm->phase == HCE_CIR_ACCUMULATE && clock == run->m_last + 1)
            cm->phase = HCE_CIR_CORRELATE;
        else if (cm->phase == HCE_CIR_CORRELATE && clock == run->detect)
            cm->phase = HCE_CIR_DETECT;
        else if (cm->phase == HCE_CIR_DETECT && clock == run->done) {
            cm->phase = HCE_CIR_DONE;
            publish();
        }
    }

    while (trigger_pending()) {
        int64_t t = cm->trigger[cm->trigger_head & (TRIGGER_RING - 1)];
        if (t + 1 > clock)
            break;
        if (t + 1 < clock)
            model_warn("trigger given after its capture clock", t);
        capture_trigger(t);
        cm->trigger_head++;
    }

    if (run->active && cm->phase == HCE_CIR_ACCUMULATE && clock <= run->m_last)
        accumulate(clock);
}

static void sync_to(int64_t clock)
{
    while (cm->now < clock) {
        int64_t next = next_event();

        if (next > clock) {
            irq_fill(cm->now + 1, clock);
            cm->now = clock;
            break;
        }
        if (next > cm->now + 1)
            irq_fill(cm->now + 1, next - 1);
        cm->now = next;
        clock_events(next);
        irq_record(next);
    }
}

/* Requests name the clock they were accepted at and never go back */
static void begin_request(long long clock)
{
    ensure_ready();
    if (clock < cm->now)
        model_warn("request before the latest clock handled", clock);
    sync_to(clock);
}

/* ----------------------------------------------------------------------------
 * Starts and aborts
 * ---------------------------------------------------------------------------- */

static int start(int64_t clock, int mode)
{
    struct cir_run *run = &cm->run;
    struct hce_cir_params par;
    uint64_t start_time = (uint64_t)cm->start_hi << 32 | cm->start_lo;

    if (cm->phase != HCE_CIR_IDLE && cm->phase != HCE_CIR_DONE) {
        cm->status |= 1u << HCE_CIR_ST_BUSY;
        return HCE_CIR_MODEL_SLVERR;
    }

    take_params(&par);
    if (!hce_cir_params_valid(&par) || (mode == HCE_CIR_START_TIME && (start_time & 3u))) {
        cm->status |= 1u << HCE_CIR_ST_CONFIG;
        return HCE_CIR_MODEL_SLVERR;
    }

    if (mode == HCE_CIR_START_TIME && start_time < 4 * (uint64_t)(clock + HCE_CIR_L0)) {
        cm->status |= 1u << HCE_CIR_ST_LATE;
        return HCE_CIR_MODEL_SLVERR;
    }

    memset(run, 0, sizeof *run);
    run->active = 1;
    run->mode = mode;
    run->start_clock = clock;
    run->par = par;
    run->m0 = run->m_last = run->detect = run->done = -1;
    if (mode == HCE_CIR_START_NOW)
        run_timeline(run, 4 * (uint64_t)(clock + HCE_CIR_L0));
    else if (mode == HCE_CIR_START_TIME)
        run_timeline(run, start_time);

    cm->result_valid = 0;
    cm->phase = HCE_CIR_ARMED;
    return HCE_CIR_MODEL_OKAY;
}

static void abort_run(void)
{
    cm->run.active = 0;
    cm->phase = HCE_CIR_IDLE;
    cm->result_valid = 0;
}

static int write_ctrl(int64_t clock, uint32_t data)
{
    if (data & 0x10u) {
        abort_run();
        return HCE_CIR_MODEL_OKAY;
    }
    if (!(data & 3u))
        return HCE_CIR_MODEL_OKAY;
    return start(clock, (int)(data & 3u));
}

/* ----------------------------------------------------------------------------
 * Register access
 * ---------------------------------------------------------------------------- */

static uint32_t *config_register(int addr, uint32_t *mask)
{
    *mask = 0xFFFFFFFFu;
    switch (addr) {
    case REG_CODE_LEN:  *mask = MASK_CODE_LEN;  return &cm->code_len;
    case REG_SPACING:   *mask = MASK_SPACING;   return &cm->spacing;
    case REG_SYMBOLS:   *mask = MASK_SYMBOLS;   return &cm->symbols;
    case REG_NOISE_WIN: *mask = MASK_NOISE_WIN; return &cm->noise_win;
    case REG_SEARCH:    *mask = MASK_SEARCH;    return &cm->search;
    case REG_THRESH:    *mask = MASK_THRESH;    return &cm->thresh;
    case REG_START_LO:  return &cm->start_lo;
    case REG_START_HI:  return &cm->start_hi;
    default:
        break;
    }
    if (addr >= REG_CODE0 && addr <= REG_CODE7) {
        if (addr == REG_CODE7)
            *mask = MASK_CODE7;
        return &cm->code[(addr - REG_CODE0) / 4];
    }
    return NULL;
}

static int read_only(int addr)
{
    switch (addr) {
    case REG_ID: case REG_LEADS: case REG_DONE_FIXED: case REG_STATE:
    case REG_COUNT_LO: case REG_COUNT_HI: case REG_TRIG_LO: case REG_TRIG_HI:
        return 1;
    default:
        return addr >= REG_RESULT && addr <= REG_RESULT_LAST;
    }
}

static int result_read(int addr, uint32_t *value)
{
    const struct hce_cir_results *res = &cm->result;

    switch (addr) {
    case 0x80: *value = (uint32_t)cm->result_valid | (uint32_t)res->not_found << 1 |
                        (uint32_t)res->edge_at_start << 2;                     break;
    case 0x84: *value = (uint32_t)res->scale;                                   break;
    case 0x88: *value = (uint32_t)res->t0;                                      break;
    case 0x8C: *value = (uint32_t)(res->t0 >> 32);                              break;
    case 0x90: *value = (uint32_t)res->peak_index;                              break;
    case 0x94: *value = (uint32_t)res->peak_power;                              break;
    case 0x98: *value = (uint32_t)(res->peak_power >> 32);                      break;
    case 0x9C: *value = (uint32_t)res->noise;                                   break;
    case 0xA0: *value = (uint32_t)(res->noise >> 32);                           break;
    case 0xA4: *value = (uint32_t)res->threshold;                               break;
    case 0xA8: *value = (uint32_t)(res->threshold >> 32);                       break;
    case 0xAC: *value = (uint32_t)res->edge_index;                              break;
    case 0xB0: *value = (uint32_t)res->edge_power;                              break;
    case 0xB4: *value = (uint32_t)(res->edge_power >> 32);                      break;
    case 0xB8: *value = (uint32_t)res->before_power;                            break;
    case 0xBC: *value = (uint32_t)(res->before_power >> 32);                    break;
    case 0xC0: *value = res->edge_frac;                                         break;
    case 0xC4: *value = res->ts_frac;                                           break;
    case 0xC8: *value = (uint32_t)res->ts_int;                                  break;
    case 0xCC: *value = (uint32_t)(res->ts_int >> 32);                          break;
    default:
        return 0;
    }
    return 1;
}

static int window_read(int addr, uint32_t *value)
{
    int tau = (addr - REG_WINDOW) / 8;

    *value = 0;
    if (!cm->result_valid)
        return HCE_CIR_MODEL_SLVERR;
    if (tau < cm->result_p)
        *value = (uint32_t)cm->cir[tau][(addr & 4) ? 1 : 0];
    return HCE_CIR_MODEL_OKAY;
}

int hce_cir_model_write(long long k, int addr, int data, int strb)
{
    uint32_t value = (uint32_t)data, mask, *reg;
    int resp = HCE_CIR_MODEL_OKAY;

    begin_request(k);
    addr &= 0x7FFC;

    if ((strb & 0xF) != 0xF)
        resp = HCE_CIR_MODEL_SLVERR;
    else if (addr >= REG_WINDOW || read_only(addr))
        resp = HCE_CIR_MODEL_SLVERR;
    else if (addr == REG_CTRL)
        resp = write_ctrl(k, value);
    else if (addr == REG_STATUS)
        cm->status &= ~value;
    else if (addr == REG_IRQ_EN)
        cm->irq_en = value & HCE_CIR_STATUS_MASK;
    else if ((reg = config_register(addr, &mask)))
        *reg = value & mask;
    else
        resp = HCE_CIR_MODEL_SLVERR;

    irq_record(cm->now);
    return resp;
}

int hce_cir_model_read(long long k, int addr, int *data)
{
    uint32_t value = 0, mask, *reg;
    uint64_t count = 4 * (uint64_t)k;
    int resp = HCE_CIR_MODEL_OKAY;

    begin_request(k);
    addr &= 0x7FFC;

    if (addr >= REG_WINDOW && addr <= REG_WINDOW_END)
        resp = window_read(addr, &value);
    else if (result_read(addr, &value))
        ;
    else if ((reg = config_register(addr, &mask)))
        value = *reg;
    else {
        switch (addr) {
        case REG_ID:         value = HCE_CIR_ID_VALUE;                          break;
        case REG_LEADS:      value = HCE_CIR_L1 << 8 | HCE_CIR_L0;              break;
        case REG_DONE_FIXED: value = HCE_CIR_F;                                 break;
        case REG_CTRL:       value = 0;                                         break;
        case REG_STATE:      value = (uint32_t)cm->phase | (uint32_t)cm->result_valid << 8; break;
        case REG_STATUS:     value = cm->status;                                break;
        case REG_IRQ_EN:     value = cm->irq_en;                                break;
        case REG_COUNT_LO:   value = (uint32_t)count;
                             cm->count_hi = (uint32_t)(count >> 32);            break;
        case REG_COUNT_HI:   value = cm->count_hi;                              break;
        case REG_TRIG_LO:    value = (uint32_t)cm->trig_time;                   break;
        case REG_TRIG_HI:    value = (uint32_t)(cm->trig_time >> 32);           break;
        default:             resp = HCE_CIR_MODEL_SLVERR;                       break;
        }
    }

    *data = (int)value;
    return resp;
}

/* ----------------------------------------------------------------------------
 * Input words, trigger, interrupt and run
 * ---------------------------------------------------------------------------- */

static int16_t sample_of(int value)
{
    return (int16_t)(((value & 0xFFF) ^ 0x800) - 0x800);
}

void hce_cir_model_adc(long long m, int i0, int i1, int i2, int i3,
                       int q0, int q1, int q2, int q3)
{
    int16_t *word;
    int64_t evicted;

    ensure_ready();

    /* Handle the clock whose word is overwritten before it is lost. This
     * only happens when the words run more than the ring ahead of the
     * requests. */
    evicted = cm->adc_clock[m & (ADC_RING - 1)];
    if (evicted != NO_CLOCK && evicted > cm->now)
        sync_to(evicted);

    cm->adc_clock[m & (ADC_RING - 1)] = m;
    word = cm->adc_word[m & (ADC_RING - 1)];
    word[0] = sample_of(i0);
    word[1] = sample_of(i1);
    word[2] = sample_of(i2);
    word[3] = sample_of(i3);
    word[4] = sample_of(q0);
    word[5] = sample_of(q1);
    word[6] = sample_of(q2);
    word[7] = sample_of(q3);
}

void hce_cir_model_trigger(long long t)
{
    ensure_ready();
    if (cm->trigger_tail - cm->trigger_head == TRIGGER_RING) {
        model_warn("too many triggers waiting for capture", t);
        abort();
    }
    cm->trigger[cm->trigger_tail & (TRIGGER_RING - 1)] = t;
    cm->trigger_tail++;
}

int hce_cir_model_irq(long long x)
{
    ensure_ready();
    if (x < 0)
        return 0;
    if (x > cm->now)
        sync_to(x);
    if (cm->irq_clock[x & (IRQ_RING - 1)] != x)
        return -1;
    return cm->irq_level[x & (IRQ_RING - 1)];
}

int hce_cir_model_run(long long *t0, long long *m_last, long long *d)
{
    const struct cir_run *run = &cm->run;

    ensure_ready();
    *t0 = *m_last = *d = -1;
    if (!run->active)
        return 0;
    if (run->t0_known) {
        *t0 = (long long)run->t0;
        *m_last = run->m_last;
        *d = run->done;
    }
    return 1;
}
