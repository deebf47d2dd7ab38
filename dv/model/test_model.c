/* ============================================================================
 * test_model.c  Self-test of the reference model against hand cases
 * ============================================================================ */
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>
#include "hce_model_priv.h"
#include "hce_farrow_coef.h"
#include "hce_noise_table.h"
#include "hce_trig_table.h"

/* ----------------------------------------------------------------------------
 * Results
 * ---------------------------------------------------------------------------- */
static int passed, failed;
static const char *test_name = "";

static void check(int ok, int line, const char *format, ...)
{
    va_list args;

    if (ok) {
        passed++;
        return;
    }
    failed++;
    printf("FAIL %s (line %d): ", test_name, line);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf("\n");
}

#define CHECK(cond, ...) check((cond), __LINE__, __VA_ARGS__)

/* ----------------------------------------------------------------------------
 * Register addresses and record fields
 * ---------------------------------------------------------------------------- */
#define A_ID          0x0000
#define A_CONFIG      0x0004
#define A_LATENCY     0x0008
#define A_LEAD        0x000C
#define A_S_MIN       0x0010
#define A_STATUS      0x0020
#define A_IRQ_EN      0x0024
#define A_CLAMP       0x0028
#define A_COUNT_LO    0x0030
#define A_COUNT_HI    0x0034
#define A_TRIG_LO     0x0038
#define A_TRIG_HI     0x003C
#define A_OUT_CTRL    0x0100
#define A_ATTEN       0x0104
#define A_NOISE_LEVEL 0x0108
#define A_NOISE_CTRL  0x010C
#define A_SEED0       0x0110
#define A_SAT_I       0x0120
#define A_SAT_Q       0x0124
#define A_SAT_CLEAR   0x0128
#define A_COMMIT_LO   0x0200
#define A_COMMIT_HI   0x0204
#define A_COMMIT_CTRL 0x0208
#define A_SEQ_STATE   0x020C
#define A_PLAY_CTRL   0x0300
#define A_BANK0_ARM   0x0304
#define A_BANK1_ARM   0x0308
#define A_START_LO    0x0310
#define A_STAGE       0x1000
#define A_SCEN        0x4000

#define LD_ALL        0x7Fu
#define LD_DELAY      0x01u
#define LD_RATE       0x02u
#define LD_PHASE      0x04u
#define LD_FREQ       0x08u
#define LD_GAIN       0x10u
#define LD_ENABLE     0x20u
#define LD_OFFSET     0x40u
#define ENABLE        0x100u
#define LAST_GROUP    0x40000000u
#define LAST_SCENARIO 0x80000000u

#define OKAY          HCE_MODEL_OKAY
#define SLVERR        HCE_MODEL_SLVERR
#define UNITY         0x4000u
#define ONE_SAMPLE    (INT64_C(1) << 40)

/* ----------------------------------------------------------------------------
 * Stimulus and capture
 * ---------------------------------------------------------------------------- */
#define INPUT_RANDOM  0
#define INPUT_CONST   1
#define INPUT_IMPULSE 2
#define CAPTURE       (1 << 18)

static int     input_mode;
static int     input_level;
static int64_t impulse_at;
static int64_t clk;
static int32_t cap_i[2][CAPTURE];
static int32_t cap_q[2][CAPTURE];
static int     dac_errors;

#define TRACE         64
#define NOT_ASKED     (-2)

static int64_t trace_from = 1;
static int64_t trace_to;
static int     trace_line[TRACE];
static int     trace_expect[TRACE];

static int x_sample(int input, int64_t j, int component)
{
    uint64_t h;

    if (j < 0)
        return 0;
    switch (input_mode) {
    case INPUT_CONST:
        return component ? 0 : input_level;
    case INPUT_IMPULSE:
        return (j == impulse_at && !component) ? input_level : 0;
    default:
        h = (uint64_t)j * 0x9E3779B97F4A7C15ull ^ (uint64_t)(input * 2 + component) * 0xC2B2AE3D27D4EB4Full;
        h ^= h >> 29;
        h *= 0xBF58476D1CE4E5B9ull;
        h ^= h >> 32;
        return (int)(h % 4095) - 2047;
    }
}

static void start(int build)
{
    hce_model_reset(build);
    clk = -1;
    input_mode = INPUT_RANDOM;
    input_level = 1000;
    dac_errors = 0;
    trace_from = 1;
    trace_to = 0;
    memset(cap_i, 0, sizeof cap_i);
    memset(cap_q, 0, sizeof cap_q);
}

/* Gives ADC words through clock to, and collects DAC words launched before it */
static void run_to(int64_t to)
{
    int o, k, input;

    while (clk < to) {
        int64_t c = clk + 1;
        int64_t m = c - 1 - HCE_LATENCY;

        /* The line of a clock is asked once its requests are all given */
        if (clk >= trace_from && clk <= trace_to)
            trace_line[clk - trace_from] = hce_model_irq(clk);

        if (m >= 0 && 4 * m + 3 < CAPTURE) {
            for (o = 0; o < HCE_OUTPUTS; o++) {
                int li[4], lq[4];
                if (hce_model_dac(o, m, &li[0], &li[1], &li[2], &li[3],
                                  &lq[0], &lq[1], &lq[2], &lq[3]) != 0)
                    dac_errors++;
                for (k = 0; k < 4; k++) {
                    cap_i[o][4 * m + k] = li[k];
                    cap_q[o][4 * m + k] = lq[k];
                }
            }
        }

        for (input = 0; input < 2; input++)
            hce_model_adc(input, c,
                          x_sample(input, 4 * c, 0), x_sample(input, 4 * c + 1, 0),
                          x_sample(input, 4 * c + 2, 0), x_sample(input, 4 * c + 3, 0),
                          x_sample(input, 4 * c, 1), x_sample(input, 4 * c + 1, 1),
                          x_sample(input, 4 * c + 2, 1), x_sample(input, 4 * c + 3, 1));
        clk = c;
    }
}

/* Output samples up to s are captured once this returns */
static void run_out(int64_t sample)
{
    run_to(sample / 4 + HCE_LATENCY + 1);
}

static int wr(int addr, uint32_t data)
{
    run_to(clk + 1);
    return hce_model_write(clk, addr, (int)data, 0xF);
}

static int wr_strobe(int addr, uint32_t data, int strobe)
{
    run_to(clk + 1);
    return hce_model_write(clk, addr, (int)data, strobe);
}

static int rd(int addr, uint32_t *data, uint32_t *mask)
{
    int d, m, resp;

    run_to(clk + 1);
    resp = hce_model_read(clk, addr, &d, &m);
    *data = (uint32_t)d;
    *mask = (uint32_t)m;
    return resp;
}

/* Decided value of one bit: 1, 0, or -1 when undecided */
static int rd_bit(int addr, int bit)
{
    uint32_t data, mask;

    rd(addr, &data, &mask);
    if (!(mask >> bit & 1u))
        return -1;
    return (int)(data >> bit & 1u);
}

static uint32_t rd_value(int addr)
{
    uint32_t data, mask;

    rd(addr, &data, &mask);
    return data;
}

/* Decided value of one bit, read in the clock of the previous request */
static int rd_bit_same_clock(int addr, int bit)
{
    int data, mask;

    hce_model_read(clk, addr, &data, &mask);
    if (!((uint32_t)mask >> bit & 1u))
        return -1;
    return (int)((uint32_t)data >> bit & 1u);
}

/* ----------------------------------------------------------------------------
 * Interrupt line trace
 * ---------------------------------------------------------------------------- */

/* Records hce_model_irq for clocks from to to, expecting 0 until told */
static void trace_irq(int64_t from, int64_t to)
{
    int i;

    if (to - from >= TRACE)
        to = from + TRACE - 1;
    trace_from = from;
    trace_to = to;
    for (i = 0; i < TRACE; i++) {
        trace_line[i] = NOT_ASKED;
        trace_expect[i] = 0;
    }
}

static void expect_irq(int64_t from, int64_t to, int value)
{
    int64_t k;

    for (k = from; k <= to; k++)
        if (k >= trace_from && k <= trace_to)
            trace_expect[k - trace_from] = value;
}

/* First traced clock off the expected line, or -1 */
static int64_t trace_off(void)
{
    int64_t k;

    for (k = trace_from; k <= trace_to; k++)
        if (trace_line[k - trace_from] != trace_expect[k - trace_from])
            return k;
    return -1;
}

static int trace_at(int64_t k)
{
    return k < trace_from || k > trace_to ? NOT_ASKED : trace_line[k - trace_from];
}

/* ----------------------------------------------------------------------------
 * Records and commits
 * ---------------------------------------------------------------------------- */
struct rec {
    uint32_t w[16];
};

static struct rec tap_record(uint32_t control, int64_t delay, int32_t rate, uint32_t gain)
{
    struct rec r;

    memset(&r, 0, sizeof r);
    r.w[0] = control;
    r.w[1] = (uint32_t)delay;
    r.w[2] = (uint32_t)(delay >> 32);
    r.w[3] = (uint32_t)rate;
    r.w[6] = gain;
    return r;
}

static struct rec group_record(int tap, uint32_t control, int64_t delay, uint64_t offset)
{
    struct rec r = tap_record(control | (uint32_t)tap << 16, delay, 0, UNITY);

    r.w[14] = (uint32_t)offset;
    r.w[15] = (uint32_t)(offset >> 32);
    return r;
}

static void stage(int tap, const struct rec *r)
{
    int w;

    for (w = 0; w < 16; w++)
        wr(A_STAGE + 0x40 * tap + 4 * w, r->w[w]);
}

static void scenario(int record, const struct rec *r)
{
    int w;

    for (w = 0; w < 16; w++)
        wr(A_SCEN + 0x40 * record + 4 * w, r->w[w]);
}

/* COMMIT_CTRL is written two clocks after the call starts */
static int commit(uint64_t time, uint32_t mask)
{
    wr(A_COMMIT_LO, (uint32_t)time);
    wr(A_COMMIT_HI, (uint32_t)(time >> 32));
    return wr(A_COMMIT_CTRL, mask);
}

static uint64_t next_ctrl_lead(void)
{
    return 4 * (uint64_t)(clk + 3) + HCE_COMMIT_LEAD;
}

/* ----------------------------------------------------------------------------
 * Constants against the shared include files
 * ---------------------------------------------------------------------------- */
static long parse_param(const char *path, const char *name)
{
    char line[512], pattern[128];
    long value = -1;
    FILE *file = fopen(path, "r");

    if (!file)
        return -1;
    snprintf(pattern, sizeof pattern, "localparam %s ", name);
    while (fgets(line, sizeof line, file)) {
        char *at = strstr(line, pattern);
        char *eq;
        if (!at || !(eq = strchr(at, '=')))
            continue;
        eq++;
        while (*eq == ' ')
            eq++;
        if (strchr(eq, '\'')) {
            char *tick = strchr(eq, '\'');
            int base = tick[1] == 'h' ? 16 : 10;
            char digits[64];
            int n = 0;
            for (tick += 2; *tick && n < 63; tick++)
                if (*tick != '_' && *tick != ';' && *tick != ' ')
                    digits[n++] = *tick;
                else if (*tick == ';')
                    break;
            digits[n] = 0;
            value = strtol(digits, NULL, base);
        } else {
            value = strtol(eq, NULL, 0);
        }
        break;
    }
    fclose(file);
    return value;
}

static void test_constants(void)
{
    const char *params = "rtl/include/hce_params.vh";
    const char *regmap = "rtl/include/hce_regmap.vh";
    long latency;

    test_name = "constants";
    latency = parse_param(params, "HCE_LAT_ROW") + parse_param(params, "HCE_LAT_MEM")
            + parse_param(params, "HCE_LAT_FARROW") + parse_param(params, "HCE_LAT_COMB");
    CHECK(latency == HCE_LATENCY, "latency %ld", latency);
    CHECK(parse_param(params, "HCE_TAPS") == HCE_TAPS, "taps");
    CHECK(parse_param(params, "HCE_COMMIT_LEAD") == HCE_COMMIT_LEAD, "commit lead");
    CHECK(parse_param(params, "HCE_S_MIN") == HCE_S_MIN, "S_MIN");
    CHECK(parse_param(params, "HCE_GROUP_MAX") == HCE_GROUP_MAX, "group max");
    CHECK(parse_param(params, "HCE_LAT_SETTING") == HCE_LAT_SETTING, "setting latency");
    CHECK(parse_param(params, "HCE_OFFSET_MAX") == (long)HCE_OFFSET_MAX, "offset max");
    CHECK(parse_param(params, "HCE_OUT_SHIFT") == HCE_OUT_SHIFT, "output shift");
    CHECK(parse_param(regmap, "HCE_ID_VALUE") == (long)HCE_ID_VALUE, "ID value");
    CHECK(parse_param(regmap, "HCE_REG_STAGE_BASE") == A_STAGE, "staging base");
    CHECK(parse_param(regmap, "HCE_REG_SCEN_BASE") == A_SCEN, "scenario base");
    CHECK(parse_param(regmap, "HCE_REG_COMMIT_CTRL") == A_COMMIT_CTRL, "COMMIT_CTRL");
    CHECK(hce_model_latency() == 34, "latency call");
}

/* ----------------------------------------------------------------------------
 * Generated tables
 * ---------------------------------------------------------------------------- */
static void test_tables(void)
{
    int i, m, mismatches = 0, close = 0;
    int32_t cosine, sine;

    test_name = "tables";
    for (i = 0; i <= 1024; i++) {
        long double exact = 65536.0L * sinl(3.14159265358979323846264338327950288L * i / 2048.0L);
        long double fraction = exact - floorl(exact);
        if (hce_trig(i) != hce_trig_table[i] || hce_trig(i) != (int)floorl(exact + 0.5L))
            mismatches++;
        if (fabsl(fraction - 0.5L) < 1e-6L)
            close++;
    }
    CHECK(mismatches == 0, "%d sine entries differ from the generated table", mismatches);
    CHECK(close == 0, "%d sine entries near a rounding tie", close);
    CHECK(hce_trig(0) == 0 && hce_trig(1024) == 65536 && hce_trig(512) == 46341, "sine anchors");

    hce_sincos(0x00000000u, &cosine, &sine);
    CHECK(cosine == 65536 && sine == 0, "phase 0");
    hce_sincos(0x40000000u, &cosine, &sine);
    CHECK(cosine == 0 && sine == 65536, "quarter turn");
    hce_sincos(0x80000000u, &cosine, &sine);
    CHECK(cosine == -65536 && sine == 0, "half turn");
    hce_sincos(0xC0000000u, &cosine, &sine);
    CHECK(cosine == 0 && sine == -65536, "three quarter turn");
    hce_sincos(0xFFF80000u, &cosine, &sine);
    CHECK(cosine == 65536 && sine == 0, "phase rounding wraps to zero");
    hce_sincos(0x0007FFFFu, &cosine, &sine);
    CHECK(cosine == 65536 && sine == 0, "phase just below half a step");
    hce_sincos(0x00080000u, &cosine, &sine);
    CHECK(cosine == hce_trig(1023) && sine == hce_trig(1), "phase at half a step");

    CHECK(HCE_FARROW_TAPS / 2 - 1 == HCE_FARROW_CENTER, "window centre H");
    CHECK(HCE_FARROW_GUARD_FRAC == 4, "subfilter guard bits");

    /* At mu = 0 (u = -1/2) the interpolator must pick w(H) */
    for (i = 0; i < HCE_FARROW_TAPS; i++) {
        double sum = 0.0;
        for (m = 0; m <= HCE_FARROW_ORDER; m++)
            sum += hce_farrow_coef[m][i] * pow(-0.5, m);
        CHECK(fabs(sum - (i == HCE_FARROW_CENTER ? 65536.0 : 0.0)) < 1e-9,
              "mu = 0 response at window index %d is %f", i, sum);
    }

    /* Worst case of every Horner stage over u, full-scale input */
    {
        double worst[HCE_FARROW_ORDER + 1] = { 0 };
        int u;
        for (u = -32768; u < 32768; u++) {
            double x = u / 65536.0;
            int stage_m;
            for (stage_m = 0; stage_m <= HCE_FARROW_ORDER; stage_m++) {
                double total = 0.0;
                for (i = 0; i < HCE_FARROW_TAPS; i++) {
                    double coefficient = 0.0;
                    for (m = HCE_FARROW_ORDER; m >= stage_m; m--)
                        coefficient = coefficient * x + hce_farrow_coef[m][i];
                    total += fabs(coefficient);
                }
                total = total * 2048.0 / 4096.0 + HCE_FARROW_ORDER + 1;
                if (total > worst[stage_m])
                    worst[stage_m] = total;
            }
        }
        for (m = 0; m <= HCE_FARROW_ORDER; m++)
            CHECK(worst[m] < 131072.0, "Horner stage %d reaches %f, beyond 18 bits", m, worst[m]);
    }
}

/* ----------------------------------------------------------------------------
 * Flag bookkeeping
 * ---------------------------------------------------------------------------- */
static void test_flag_rules(void)
{
    struct hce_flag flag;

    test_name = "flag rules";
    memset(&flag, 0, sizeof flag);
    hce_flag_init(&flag);

    /* Exact events against clears in request order */
    hce_flag_event(&flag, HCE_POS_EVENT(10), HCE_POS_EVENT(10), 0);
    CHECK(hce_flag_state(&flag, HCE_POS_READ(9)) == HCE_NO, "before the event");
    CHECK(hce_flag_state(&flag, HCE_POS_READ(10)) == HCE_YES, "read in the clock of the event");
    hce_flag_clear(&flag, HCE_POS_WRITE(10));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(10)) == HCE_NO,
          "a clear takes the event of its own output clock");
    hce_flag_event(&flag, HCE_POS_WRITE(12), HCE_POS_WRITE(12), 0);
    CHECK(hce_flag_state(&flag, HCE_POS_READ(12)) == HCE_YES, "refusal seen in its own clock");
    hce_flag_event(&flag, HCE_POS_EVENT(14), HCE_POS_EVENT(14), 0);
    hce_flag_clear(&flag, HCE_POS_WRITE(13));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(13)) == HCE_NO, "refusal of an earlier write cleared");
    CHECK(hce_flag_state(&flag, HCE_POS_READ(14)) == HCE_YES, "event of a later clock survives");
    hce_flag_clear(&flag, HCE_POS_WRITE(15));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(15)) == HCE_NO, "cleared again");

    /* Events with a window */
    hce_flag_event(&flag, HCE_POS_EVENT(20), HCE_POS_EVENT(26), 0);
    CHECK(hce_flag_state(&flag, HCE_POS_READ(19)) == HCE_NO, "before earliest");
    CHECK(hce_flag_state(&flag, HCE_POS_READ(23)) == HCE_MAYBE, "inside the window");
    CHECK(hce_flag_state(&flag, HCE_POS_READ(26)) == HCE_YES, "at latest");
    hce_flag_clear(&flag, HCE_POS_WRITE(24));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(30)) == HCE_MAYBE, "clear inside the window");
    hce_flag_prune(&flag, HCE_POS_EVENT(28));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(30)) == HCE_MAYBE, "clear inside the window, pruned");
    hce_flag_clear(&flag, HCE_POS_WRITE(30));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(30)) == HCE_NO, "clear after the window");
    hce_flag_prune(&flag, HCE_POS_EVENT(40));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(40)) == HCE_NO, "pruned and cleared");

    hce_flag_event(&flag, HCE_POS_EVENT(50), HCE_POS_EVENT(52), 1);
    CHECK(hce_flag_state(&flag, HCE_POS_READ(60)) == HCE_MAYBE, "optional event");
    hce_flag_prune(&flag, HCE_POS_EVENT(58));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(60)) == HCE_MAYBE, "optional event, pruned");
    hce_flag_clear(&flag, HCE_POS_WRITE(61));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(61)) == HCE_NO, "optional event cleared");

    /* Interrupt line view */
    hce_flag_init(&flag);
    hce_flag_event(&flag, HCE_POS_EVENT(70), HCE_POS_EVENT(70), 0);
    CHECK(hce_flag_line(&flag, 70) == HCE_YES, "line takes the event of its clock");
    hce_flag_clear(&flag, HCE_POS_WRITE(70));
    CHECK(hce_flag_line(&flag, 70) == HCE_NO, "event cleared by the write of its clock left out");
    hce_flag_event(&flag, HCE_POS_EVENT(72), HCE_POS_EVENT(72), 0);
    hce_flag_clear(&flag, HCE_POS_WRITE(73));
    CHECK(hce_flag_line(&flag, 73) == HCE_YES, "clear of a later clock not yet on the line");
    CHECK(hce_flag_line(&flag, 74) == HCE_NO, "clear on the line one clock later");

    /* Window cleared in its first clock */
    hce_flag_event(&flag, HCE_POS_EVENT(80), HCE_POS_EVENT(84), 0);
    hce_flag_clear(&flag, HCE_POS_WRITE(80));
    CHECK(hce_flag_state(&flag, HCE_POS_READ(80)) == HCE_NO, "read with the clear");
    CHECK(hce_flag_line(&flag, 80) == HCE_NO, "line in the first clock");
    CHECK(hce_flag_line(&flag, 81) == HCE_MAYBE, "line in the second clock");
    CHECK(hce_flag_state(&flag, HCE_POS_READ(90)) == HCE_MAYBE, "read after the window");
    hce_flag_free(&flag);
}

/* ----------------------------------------------------------------------------
 * Register map
 * ---------------------------------------------------------------------------- */
static void test_registers(void)
{
    uint32_t data, mask;
    int resp;

    test_name = "registers";
    start(HCE_MODEL_DUPLEX);
    run_to(5);

    CHECK(rd(A_ID, &data, &mask) == OKAY && data == 0x48434531u && mask == 0xFFFFFFFFu, "ID");
    rd(A_CONFIG, &data, &mask);
    CHECK(data == (0u | 12u << 8 | (uint32_t)HCE_FARROW_TAPS << 16 | (uint32_t)HCE_FARROW_ORDER << 24),
          "CONFIG %08x", data);
    CHECK(rd_value(A_LATENCY) == 34, "LATENCY");
    CHECK(rd_value(A_LEAD) == 64, "COMMIT_LEAD");
    CHECK(rd_value(A_S_MIN) == 128, "S_MIN");
    CHECK(rd_value(A_ATTEN) == 0x8000 && rd_value(A_ATTEN + 0x40) == 0x8000, "ATTEN reset");
    CHECK(rd(A_STATUS, &data, &mask) == OKAY && data == 0 && mask == 0xFFFFFFFFu, "STATUS reset");
    CHECK(rd_value(A_SEQ_STATE) == 0, "SEQ_STATE reset");
    CHECK(rd(0x0003, &data, &mask) == OKAY && data == 0x48434531u, "address bits 1:0 ignored");

    /* Unmapped */
    CHECK(rd(0x0014, &data, &mask) == SLVERR && data == 0, "unmapped read");
    CHECK(wr(0x0014, 1) == SLVERR, "unmapped write");
    CHECK(rd(0x012C, &data, &mask) == SLVERR, "unmapped output offset");
    CHECK(rd(0x0180, &data, &mask) == SLVERR, "no third output");
    CHECK(rd(0x1300, &data, &mask) == SLVERR, "beyond the staging set");

    /* Read only and write-trigger */
    CHECK(wr(A_ID, 0) == SLVERR, "RO write refused");
    CHECK(wr(A_SEQ_STATE, 0) == SLVERR, "SEQ_STATE write refused");
    CHECK(rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 0, "RO write sets no flag");
    CHECK(rd(A_NOISE_CTRL, &data, &mask) == OKAY && data == 0, "WT reads zero");
    CHECK(rd(A_COMMIT_CTRL, &data, &mask) == OKAY && data == 0, "COMMIT_CTRL reads zero");

    /* Partial strobe changes nothing */
    CHECK(wr_strobe(A_ATTEN, 0x1234, 0x7) == SLVERR, "partial strobe refused");
    CHECK(rd_value(A_ATTEN) == 0x8000, "partial strobe kept ATTEN");
    CHECK(wr_strobe(A_STATUS, 0xFFFFFFFFu, 0x1) == SLVERR, "partial strobe on W1C");
    CHECK(wr_strobe(A_COMMIT_LO, 5, 0x0) == SLVERR && rd_value(A_COMMIT_LO) == 0, "zero strobe");

    /* Write first when a read meets it in one clock */
    run_to(clk + 1);
    resp = hce_model_write(clk, A_ATTEN, 0x1234, 0xF);
    CHECK(resp == OKAY, "ATTEN write");
    hce_model_read(clk, A_ATTEN, (int *)&data, (int *)&mask);
    CHECK(data == 0x1234, "read in the clock of the write sees it");

    /* Reserved bits */
    CHECK(wr(A_ATTEN, 0xFFFF8001u) == OKAY && rd_value(A_ATTEN) == 0x8001u, "ATTEN reserved bits");
    CHECK(wr(A_OUT_CTRL, 0xFFu) == OKAY && rd_value(A_OUT_CTRL) == 1u, "OUT_CTRL reserved bits");
    CHECK(wr(A_IRQ_EN, 0xFFFFFFFFu) == OKAY && rd_value(A_IRQ_EN) == 0x7FFu, "IRQ_EN reserved bits");
    CHECK(wr(A_STAGE + 0x40 * 3, 0xFFFFFFFFu) == OKAY && rd_value(A_STAGE + 0x40 * 3) == 0xC00F017Fu,
          "CONTROL reserved bits");
    CHECK(wr(A_STAGE + 8, 0xFFFFFFFFu) == OKAY && rd_value(A_STAGE + 8) == 0x1FFFFFu, "DELAY_HI bits");
    CHECK(wr(A_STAGE + 4 * 13, 0xDEADBEEFu) == OKAY && rd_value(A_STAGE + 4 * 13) == 0xDEADBEEFu,
          "RESERVED word stored");

    /* Noise level below 3.0 */
    CHECK(wr(A_NOISE_LEVEL, 0x3000) == OKAY, "noise 3.0");
    CHECK(wr(A_NOISE_LEVEL, 0x2FFF) == SLVERR, "noise below 3.0");
    CHECK(rd_value(A_NOISE_LEVEL) == 0x3000, "refused level kept the old value");
    CHECK(rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 1, "PROG_ERR from noise level");
    CHECK(wr(A_NOISE_LEVEL, 0x11800) == OKAY, "noise 0x1800 * 2^(1-12) = 3.0");
    CHECK(wr(A_NOISE_LEVEL, 0x117FF) == SLVERR, "noise just below 3.0 with exponent");
    CHECK(wr(A_NOISE_LEVEL, 0xC0003) == OKAY, "noise 3 * 2^0 = 3.0");
    CHECK(wr(A_NOISE_LEVEL, 0xC0002) == SLVERR, "noise 2.0 refused");
    CHECK(wr(A_NOISE_LEVEL, 0xD0001) == SLVERR, "noise 1 * 2^1 = 2.0 refused");
    CHECK(wr(A_NOISE_LEVEL, 0xE0001) == OKAY, "noise 1 * 2^2 = 4.0");
    CHECK(wr(A_NOISE_LEVEL, 0) == OKAY && rd_value(A_NOISE_LEVEL) == 0, "noise off");
    CHECK(wr(A_NOISE_LEVEL, 0xF0000) == OKAY, "zero mantissa is a zero deviation");

    /* W1C */
    CHECK(wr(A_STATUS, 0) == OKAY && rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 1, "write zero keeps flag");
    CHECK(wr(A_STATUS, 1u << HCE_ST_PROG_ERR) == OKAY && rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 0,
          "write one clears flag");

    /* Sample count and its shadow */
    run_to(1000);
    CHECK(rd(A_COUNT_LO, &data, &mask) == OKAY && data == 4 * 1001u && mask == 0xFFFFFFFFu, "COUNT_LO");
    run_to(2000);
    CHECK(rd_value(A_COUNT_HI) == 0, "COUNT_HI");

    /* Seeds read their reset values, then read back */
    resp = rd(A_SEED0, &data, &mask);
    CHECK(resp == OKAY && data == 0x243F6A88u && mask == 0xFFFFFFFFu, "SEED0 reset value %08x", data);
    CHECK(wr(A_SEED0, 0xA5A5A5A5u) == OKAY && rd(A_SEED0, &data, &mask) == OKAY
          && data == 0xA5A5A5A5u && mask == 0xFFFFFFFFu, "seed read back");
}

/* ----------------------------------------------------------------------------
 * One tap at an integer delay
 * ---------------------------------------------------------------------------- */

/* Rounding of the subfilters and of Horner at u = -1/2 stays below 2 units,
 * so the output is within 1 DAC LSB of 16 * x(s - d). */
static int near16(int32_t code, int x)
{
    return abs(code - 16 * x) <= 1;
}

static void test_integer_delay(void)
{
    struct rec r;
    uint64_t time;
    int64_t s;
    int o, bad_before = 0, bad_after[2] = { 0, 0 }, exact = 0;
    const int delay = 37;

    test_name = "integer delay";
    start(HCE_MODEL_DUPLEX);
    run_to(10);

    r = tap_record(LD_ALL | ENABLE, delay * ONE_SAMPLE, 0, UNITY);
    stage(0, &r);
    time = next_ctrl_lead() + 3;
    CHECK(time % 4 == 3, "commit lane 3");
    CHECK(commit(time, 1) == OKAY, "commit accepted");
    CHECK(rd_bit(A_SEQ_STATE, 0) == 1, "commit pending");

    run_out((int64_t)time + 4000);
    CHECK(dac_errors == 0, "DAC calls answered");

    for (s = 0; s < (int64_t)time; s++)
        for (o = 0; o < 2; o++)
            if (cap_i[o][s] != 0 || cap_q[o][s] != 0)
                bad_before++;
    for (s = (int64_t)time; s < (int64_t)time + 4000; s++)
        for (o = 0; o < 2; o++) {
            if (!near16(cap_i[o][s], x_sample(o, s - delay, 0))
                || !near16(cap_q[o][s], x_sample(o, s - delay, 1)))
                bad_after[o]++;
            if (cap_i[o][s] == 16 * x_sample(o, s - delay, 0))
                exact++;
        }
    CHECK(bad_before == 0, "%d nonzero samples before the commit", bad_before);
    CHECK(bad_after[0] == 0, "%d output 0 samples off 16 x(s - d)", bad_after[0]);
    CHECK(bad_after[1] == 0, "%d output 1 samples off 16 x(s - d) of input b", bad_after[1]);
    CHECK(exact > 4000, "most samples exact (%d)", exact);
    CHECK(rd_bit(A_SEQ_STATE, 0) == 0, "commit no longer pending");
    CHECK(rd_bit(A_STATUS, HCE_ST_COMMIT) == 1, "COMMIT set");
    CHECK(rd_bit(A_STATUS, HCE_ST_CLAMP) == 0, "no CLAMP");
}

/* ----------------------------------------------------------------------------
 * Half-sample delay reads out the first subfilter
 * ---------------------------------------------------------------------------- */
static void test_fraction(void)
{
    struct rec r;
    uint64_t time;
    int i, bad = 0, m, u_index;
    const int delay = 20;
    const int64_t fractions[3] = { 0x8000, 0x4000, 0xC123 };

    test_name = "fraction";
    for (u_index = 0; u_index < 3; u_index++) {
        int64_t mu = fractions[u_index];
        int64_t u = mu - 32768;

        start(HCE_MODEL_DUPLEX);
        input_mode = INPUT_IMPULSE;
        input_level = 1024;
        impulse_at = 2000;
        run_to(10);
        r = tap_record(LD_ALL | ENABLE, delay * ONE_SAMPLE + (mu << 24), 0, UNITY);
        stage(0, &r);
        time = next_ctrl_lead();
        CHECK(commit(time, 1) == OKAY, "commit");
        run_out(impulse_at + delay + 20);

        /* Output s sees the impulse at window index i = s - n + H - impulse */
        for (i = 0; i < HCE_FARROW_TAPS; i++) {
            int64_t s = impulse_at + delay - HCE_FARROW_CENTER + i;
            int64_t b[HCE_FARROW_ORDER + 1], h;
            for (m = 0; m <= HCE_FARROW_ORDER; m++)
                b[m] = (hce_farrow_coef[m][i] * (int64_t)input_level + 2048) >> 12;
            h = b[HCE_FARROW_ORDER];
            for (m = HCE_FARROW_ORDER - 1; m >= 0; m--)
                h = ((h * u + 32768) >> 16) + b[m];
            if (cap_i[0][s] != h)
                bad++;
        }
        CHECK(cap_i[0][impulse_at + delay - HCE_FARROW_CENTER - 1] == 0, "before the window");
        CHECK(cap_i[0][impulse_at + delay - HCE_FARROW_CENTER + HCE_FARROW_TAPS] == 0, "after the window");
    }
    CHECK(bad == 0, "%d impulse response samples differ from the table", bad);
}

/* ----------------------------------------------------------------------------
 * Enable
 * ---------------------------------------------------------------------------- */
static void test_disabled(void)
{
    struct rec r;
    uint64_t time, off;
    int64_t s;
    int t, nonzero = 0, after = 0;

    test_name = "disabled taps";
    start(HCE_MODEL_DUPLEX);
    run_to(10);

    /* Every tap loaded with gain and delay but not enabled */
    for (t = 0; t < HCE_TAPS; t++) {
        r = tap_record(LD_DELAY | LD_GAIN, (t + 1) * ONE_SAMPLE, 0, UNITY);
        stage(t, &r);
    }
    time = next_ctrl_lead();
    CHECK(commit(time, HCE_TAP_MASK) == OKAY, "commit of disabled taps");
    run_out((int64_t)time + 2000);
    for (s = 0; s < (int64_t)time + 2000; s++)
        if (cap_i[0][s] || cap_q[0][s] || cap_i[1][s] || cap_q[1][s])
            nonzero++;
    CHECK(nonzero == 0, "%d nonzero samples from disabled taps", nonzero);

    /* Enable tap 4 only, then disable it again at a later lane */
    r = tap_record(LD_ENABLE | ENABLE, 0, 0, 0);
    run_to(clk + 20);
    stage(4, &r);
    time = next_ctrl_lead() + 1;
    CHECK(commit(time, 1u << 4) == OKAY, "enable");
    run_to((int64_t)time / 4);
    r = tap_record(LD_ENABLE, 0, 0, 0);
    stage(4, &r);
    off = next_ctrl_lead() + 2;
    CHECK(commit(off, 1u << 4) == OKAY, "disable");
    run_out((int64_t)off + 500);

    for (s = (int64_t)time - 50; s < (int64_t)off + 500; s++) {
        int expect_on = s >= (int64_t)time && s < (int64_t)off;
        if (expect_on && near16(cap_i[0][s], x_sample(0, s - 5, 0)))
            after++;
        if (!expect_on && (cap_i[0][s] || cap_q[0][s]))
            nonzero++;
    }
    CHECK(after == (int)(off - time), "tap 4 follows delay 5 while enabled (%d of %d)",
          after, (int)(off - time));
    CHECK(nonzero == 0, "%d nonzero samples while disabled", nonzero);
}

/* ----------------------------------------------------------------------------
 * Commit lead, busy and cancel
 * ---------------------------------------------------------------------------- */
static void test_commit_rules(void)
{
    struct rec r;
    uint64_t time, lead;
    int64_t ctrl_clock, commit_clock;

    test_name = "commit rules";
    start(HCE_MODEL_DUPLEX);
    run_to(10);
    r = tap_record(LD_ALL | ENABLE, 3 * ONE_SAMPLE, 0, UNITY);
    stage(0, &r);

    /* One sample inside the lead */
    lead = next_ctrl_lead();
    CHECK(commit(lead - 1, 1) == SLVERR, "T = 4k + lead - 1 refused");
    CHECK(rd_bit(A_STATUS, HCE_ST_LATE) == 1, "LATE set");
    CHECK(rd_bit(A_SEQ_STATE, 0) == 0, "late commit not pending");
    CHECK(wr(A_STATUS, 1u << HCE_ST_LATE) == OKAY && rd_bit(A_STATUS, HCE_ST_LATE) == 0, "LATE cleared");

    /* Exactly at the lead */
    lead = next_ctrl_lead();
    time = lead;
    CHECK(commit(time, 1) == OKAY, "T = 4k + lead accepted");
    CHECK(rd_bit(A_STATUS, HCE_ST_LATE) == 0, "no LATE");

    /* Busy keeps the pending commit */
    CHECK(commit(time + 400, 2) == SLVERR, "second commit refused");
    CHECK(rd_bit(A_STATUS, HCE_ST_BUSY) == 1, "BUSY set");

    /* COMMIT and the end of pending at the commit clock exactly */
    commit_clock = (int64_t)time / 4;
    run_to(commit_clock - 2);
    CHECK(rd_bit(A_SEQ_STATE, 0) == 1, "pending in the clock before");
    CHECK(rd_bit(A_STATUS, HCE_ST_COMMIT) == 1 && clk == commit_clock,
          "COMMIT seen by a read at the commit clock");
    CHECK(rd_bit(A_SEQ_STATE, 0) == 0, "no longer pending");
    run_out((int64_t)time + 100);
    CHECK(near16(cap_i[0][time], x_sample(0, (int64_t)time - 3, 0)) && cap_i[0][time - 1] == 0,
          "commit took effect at T exactly");

    /* Cancel with the time outside the lead: nothing happens */
    r = tap_record(LD_DELAY, 9 * ONE_SAMPLE, 0, 0);
    stage(0, &r);
    CHECK(wr(A_STATUS, 0x7FF) == OKAY, "clear flags");
    time = next_ctrl_lead() + 200;
    CHECK(commit(time, 1) == OKAY, "commit to cancel");
    ctrl_clock = clk + 1;
    CHECK(4 * (uint64_t)ctrl_clock + HCE_COMMIT_LEAD <= time, "cancel outside the lead");
    CHECK(wr(A_COMMIT_CTRL, 0x80000000u) == OKAY, "cancel accepted");
    CHECK(rd_bit(A_SEQ_STATE, 0) == 0, "cancelled");
    run_out((int64_t)time + 200);
    CHECK(near16(cap_i[0][time + 10], x_sample(0, (int64_t)time + 10 - 3, 0)), "delay unchanged");
    CHECK(rd_bit(A_STATUS, HCE_ST_COMMIT) == 0, "no COMMIT after a cancel");

    /* Cancel inside the lead: the commit still takes effect */
    time = next_ctrl_lead() + 4 * 3;
    CHECK(commit(time, 1) == OKAY, "commit inside a later cancel");
    run_to(((int64_t)time - HCE_COMMIT_LEAD) / 4 + 1);
    CHECK(4 * (uint64_t)(clk + 1) + HCE_COMMIT_LEAD > time, "cancel inside the lead");
    CHECK(wr(A_COMMIT_CTRL, 0x80000000u) == OKAY, "late cancel returns OKAY");
    run_out((int64_t)time + 200);
    CHECK(near16(cap_i[0][time + 10], x_sample(0, (int64_t)time + 10 - 9, 0)), "late cancel ignored");
    CHECK(rd_bit(A_STATUS, HCE_ST_COMMIT) == 1, "COMMIT after a late cancel");

    /* Mask zero is accepted and changes nothing */
    time = next_ctrl_lead();
    CHECK(commit(time, 0) == OKAY, "zero mask accepted");
    run_out((int64_t)time + 100);
    CHECK(near16(cap_i[0][time + 10], x_sample(0, (int64_t)time + 10 - 9, 0)), "zero mask applied nothing");

    /* Staging writes after the commit write are not part of it */
    r = tap_record(LD_DELAY, 30 * ONE_SAMPLE, 0, 0);
    stage(0, &r);
    time = next_ctrl_lead() + 100;
    CHECK(commit(time, 1) == OKAY, "commit");
    r = tap_record(LD_DELAY, 50 * ONE_SAMPLE, 0, 0);
    stage(0, &r);
    run_out((int64_t)time + 100);
    CHECK(near16(cap_i[0][time + 10], x_sample(0, (int64_t)time + 10 - 30, 0)), "staging copied at the write");
}

/* ----------------------------------------------------------------------------
 * Saturation with every tap in phase
 * ---------------------------------------------------------------------------- */
static void test_saturation(void)
{
    struct rec r;
    uint64_t on, off;
    int64_t s;
    int t, bad = 0, resp;
    uint32_t data, mask;

    test_name = "saturation";
    start(HCE_MODEL_DUPLEX);
    input_mode = INPUT_CONST;
    input_level = 2047;
    run_to(10);

    for (t = 0; t < HCE_TAPS; t++) {
        r = tap_record(LD_ALL | ENABLE, 2 * ONE_SAMPLE, 0, UNITY);
        stage(t, &r);
    }
    on = next_ctrl_lead() + 1;
    CHECK(commit(on, HCE_TAP_MASK) == OKAY, "twelve taps");
    for (t = 0; t < HCE_TAPS; t++) {
        r = tap_record(LD_ENABLE, 0, 0, 0);
        stage(t, &r);
    }
    run_to((int64_t)on / 4 + 40);
    off = next_ctrl_lead() + 2;
    CHECK(commit(off, HCE_TAP_MASK) == OKAY, "off again");
    run_out((int64_t)off + 100);

    for (s = (int64_t)on; s < (int64_t)off; s++)
        if (cap_i[0][s] != 32767 || cap_q[0][s] != 0)
            bad++;
    CHECK(bad == 0, "%d samples not saturated at +32767", bad);
    CHECK(cap_i[0][on - 1] == 0 && cap_i[0][off] == 0, "saturation bounded by the commits");

    run_to(clk + 10);
    resp = rd(A_SAT_I, &data, &mask);
    CHECK(resp == OKAY && mask == 0xFFFFFFFFu && data == off - on,
          "SAT_I %u (mask %08x), expected %u", data, mask, (unsigned)(off - on));
    CHECK(rd(A_SAT_Q, &data, &mask) == OKAY && data == 0 && mask == 0xFFFFFFFFu, "SAT_Q");
    CHECK(rd(A_SAT_I + 0x40, &data, &mask) == OKAY && data == off - on && mask == 0xFFFFFFFFu,
          "output 1 saturates from input b");
    CHECK(rd_bit(A_STATUS, HCE_ST_SAT) == 1, "SAT flag");

    CHECK(wr(A_SAT_CLEAR, 1) == OKAY, "SAT clear");
    CHECK(rd_value(A_SAT_I) == off - on, "clear acts two clocks later");
    run_to(clk + 1);
    CHECK(rd(A_SAT_I, &data, &mask) == OKAY && data == 0 && mask == 0xFFFFFFFFu, "SAT_I cleared");
}

static void test_saturation_negative(void)
{
    struct rec r;
    uint64_t on;
    int t, resp;
    uint32_t data, mask;

    test_name = "negative saturation";
    start(HCE_MODEL_DUPLEX);
    input_mode = INPUT_CONST;
    input_level = -2048;
    run_to(10);
    for (t = 0; t < HCE_TAPS; t++) {
        r = tap_record(LD_ALL | ENABLE, 0, 0, UNITY);
        stage(t, &r);
    }
    on = next_ctrl_lead();
    CHECK(commit(on, HCE_TAP_MASK) == OKAY, "commit");
    run_out((int64_t)on + 40);
    CHECK(cap_i[0][on] == -32768 && cap_i[0][on + 39] == -32768, "negative full scale");

    /* Counting continues, so the newest bits are undecided */
    resp = rd(A_SAT_I, &data, &mask);
    CHECK(resp == OKAY && mask != 0xFFFFFFFFu && (mask & 0xFFFF0000u) == 0xFFFF0000u,
          "running count partly undecided (mask %08x)", mask);

    /* One tap at -2048 is exactly -32768 and does not saturate */
    start(HCE_MODEL_DUPLEX);
    input_mode = INPUT_CONST;
    input_level = -2048;
    run_to(10);
    r = tap_record(LD_ALL | ENABLE, 0, 0, UNITY);
    stage(0, &r);
    on = next_ctrl_lead();
    CHECK(commit(on, 1) == OKAY, "commit");
    run_out((int64_t)on + 100);
    run_to(clk + 10);
    CHECK(cap_i[0][on + 50] == -32768, "one tap at full scale");
    CHECK(rd(A_SAT_I, &data, &mask) == OKAY && data == 0 && mask == 0xFFFFFFFFu, "no saturation count");
    CHECK(rd_bit(A_STATUS, HCE_ST_SAT) == 0, "no SAT flag");
}

/* An attenuation chosen so that v is exactly 32768 must saturate */
static void test_saturation_edge(void)
{
    struct rec r;
    uint64_t time;
    int64_t k, m, y, att, v_edge, v_below;
    uint32_t data, mask;
    int resp;

    test_name = "saturation edge";
    start(HCE_MODEL_DUPLEX);
    input_mode = INPUT_CONST;
    input_level = 1100;
    run_to(10);
    r = tap_record(LD_ALL | ENABLE, 0, 0, UNITY);
    stage(0, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1) == OKAY, "commit");
    run_out((int64_t)time + 100);
    y = cap_i[0][time + 50];

    /* v = rnd(16384 * y * ATT, 29) = rnd(y * ATT, 15) */
    att = (int64_t)ceil(32767.5 * 32768.0 / (double)y);
    v_edge = (y * att + 16384) >> 15;
    v_below = (y * (att - 1) + 16384) >> 15;
    CHECK(att <= 0xFFFF && v_edge == 32768 && v_below == 32767, "edge ATT %lld", (long long)att);

    CHECK(wr(A_ATTEN, (uint32_t)(att - 1)) == OKAY, "just below");
    run_to(clk + 20);
    CHECK(wr(A_ATTEN, (uint32_t)att) == OKAY, "edge");
    k = clk;
    run_to(clk + HCE_LATENCY + 20);
    m = k + HCE_LAT_SETTING - HCE_LATENCY;
    CHECK(cap_i[0][4 * m - 1] == 32767, "32767 below the edge");
    CHECK(cap_i[0][4 * m] == 32767, "32768 saturated to 32767");
    resp = rd(A_SAT_I, &data, &mask);
    CHECK(resp == OKAY && data > 0 && (data & 3) == 0 && (mask & 0xFFFF0000u) == 0xFFFF0000u,
          "samples at 32768 counted (%u/%08x)", data, mask);
}

/* ----------------------------------------------------------------------------
 * Gain ramp
 * ---------------------------------------------------------------------------- */
static int32_t rnd_int(int64_t value, int shift)
{
    return (int32_t)((value + (INT64_C(1) << (shift - 1))) >> shift);
}

static void test_gain_ramp(void)
{
    struct rec r;
    uint64_t time, time2;
    int64_t s;
    int32_t unity;
    int bad = 0, bad2 = 0;
    const int ramp = 1024;
    const int ramp2 = 1536;

    test_name = "gain ramp";
    start(HCE_MODEL_DUPLEX);
    input_mode = INPUT_CONST;
    input_level = 1000;
    run_to(10);

    /* From zero to unity: ST = 2^30 / 1024 = 2^20 */
    r = tap_record(LD_ALL | ENABLE, 5 * ONE_SAMPLE, 0, UNITY);
    r.w[7] = 1u << 20;
    r.w[9] = ramp;
    stage(0, &r);
    time = next_ctrl_lead() + 2;
    CHECK(commit(time, 1) == OKAY, "ramp commit");

    /* From unity to -0.5: ST = (-2^29 - 2^30) / 1536 = -2^20 */
    r = tap_record(LD_GAIN, 0, 0, 0xE000u);
    r.w[7] = (uint32_t)-(1 << 20);
    r.w[9] = ramp2;
    time2 = time + ramp + 500;
    run_out((int64_t)time + 10);
    stage(0, &r);
    CHECK(commit(time2, 1) == OKAY, "second ramp commit");
    run_out((int64_t)time2 + ramp2 + 200);

    /* At unity the combiner passes y through, so y is read off the plateau */
    unity = cap_i[0][time + ramp + 100];
    CHECK(near16(unity, 1000), "plateau %d", unity);

    for (s = (int64_t)time; s < (int64_t)time + ramp + 100; s++) {
        int64_t g = s < (int64_t)time + ramp ? ((s - (int64_t)time) << 20) >> 16 : 0x4000;
        if (cap_i[0][s] != rnd_int(g * unity, 14))
            bad++;
    }
    CHECK(bad == 0, "%d samples off the first ramp", bad);
    CHECK(cap_i[0][time - 1] == 0 && cap_i[0][time] == 0 && cap_i[0][time + 1] != 0, "ramp starts at T");
    CHECK(cap_i[0][time + ramp] == unity && cap_i[0][time + ramp - 1] != unity, "ramp lands at T + N");

    for (s = (int64_t)time2; s < (int64_t)time2 + ramp2 + 100; s++) {
        int64_t acc = s < (int64_t)time2 + ramp2
                    ? (INT64_C(1) << 30) - ((s - (int64_t)time2) << 20) : -(INT64_C(1) << 29);
        int64_t g = acc >> 16;
        if (cap_i[0][s] != rnd_int(g * unity, 14))
            bad2++;
    }
    CHECK(bad2 == 0, "%d samples off the second ramp", bad2);
    CHECK(cap_i[0][time2 + ramp2] == rnd_int(-0x2000 * (int64_t)unity, 14), "lands on -0.5");
}

static void test_gain_wrap(void)
{
    struct rec r;
    uint64_t time;
    int64_t s;
    int32_t unity;
    int bad = 0;

    test_name = "gain wrap";
    start(HCE_MODEL_DUPLEX);
    input_mode = INPUT_CONST;
    input_level = 1000;
    run_to(10);

    /* Unity first, then a ramp whose step overshoots and wraps modulo 2^32 */
    r = tap_record(LD_ALL | ENABLE, 0, 0, UNITY);
    stage(0, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1) == OKAY, "unity");
    run_out((int64_t)time + 100);
    unity = cap_i[0][time + 50];

    r = tap_record(LD_GAIN, 0, 0, 0x2000u);
    r.w[7] = 0x40000000u;
    r.w[9] = 8;
    stage(0, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1) == OKAY, "wrapping ramp");
    run_out((int64_t)time + 100);
    for (s = (int64_t)time; s < (int64_t)time + 20; s++) {
        uint32_t acc = s < (int64_t)time + 8 ? 0x40000000u + (uint32_t)(s - (int64_t)time) * 0x40000000u
                                             : 0x20000000u;
        int64_t g = (int32_t)acc >> 16;
        if (cap_i[0][s] != rnd_int(g * unity, 14))
            bad++;
    }
    CHECK(bad == 0, "%d samples off the wrapping ramp", bad);
}

/* ----------------------------------------------------------------------------
 * Doppler phase and rotation
 * ---------------------------------------------------------------------------- */
static void test_rotation(void)
{
    struct rec r;
    uint64_t time;
    int64_t s;
    int bad = 0;

    test_name = "rotation";
    start(HCE_MODEL_DUPLEX);
    input_mode = INPUT_CONST;
    input_level = 1000;
    run_to(10);

    /* Quarter turn per sample starting at a quarter turn */
    r = tap_record(LD_ALL | ENABLE, 0, 0, UNITY);
    r.w[4] = 0x40000000u;
    r.w[5] = 0x40000000u;
    stage(0, &r);
    time = next_ctrl_lead() + 1;
    CHECK(commit(time, 1) == OKAY, "commit");
    run_out((int64_t)time + 200);

    for (s = (int64_t)time; s < (int64_t)time + 200; s++) {
        int quarter = (int)((s - (int64_t)time + 1) & 3);
        int32_t ei = quarter == 0 ? 16000 : quarter == 2 ? -16000 : 0;
        int32_t eq = quarter == 1 ? 16000 : quarter == 3 ? -16000 : 0;
        if (abs(cap_i[0][s] - ei) > 1 || abs(cap_q[0][s] - eq) > 1)
            bad++;
    }
    CHECK(bad == 0, "%d samples off the rotation", bad);
}

/* ----------------------------------------------------------------------------
 * Delay clamp at both bounds
 * ---------------------------------------------------------------------------- */
static void test_clamp(void)
{
    struct rec r;
    uint64_t time;
    int64_t m, s;
    int k, bad = 0, lanes_bad = 0;
    const struct hce_lanes *lanes;

    test_name = "clamp";
    start(HCE_MODEL_DUPLEX);
    run_to(10);

    r = tap_record(LD_ALL | ENABLE, 4000 * ONE_SAMPLE, 0, UNITY);
    stage(2, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1u << 2) == OKAY, "delay 4000");
    run_out((int64_t)time + 10);
    CHECK(rd_value(A_CLAMP) == 0 && rd_bit(A_STATUS, HCE_ST_CLAMP) == 0, "no clamp yet");

    /* Lane 0 load of delay 0 with the most negative rate */
    r = tap_record(LD_DELAY | LD_RATE, 0, INT32_MIN, 0);
    stage(2, &r);
    time = next_ctrl_lead();
    CHECK(time % 4 == 0, "lane 0");
    CHECK(commit(time, 1u << 2) == OKAY, "delay 0, rate -2^31");
    run_out((int64_t)time + 400);

    m = (int64_t)time / 4;
    lanes = &hce_md->clock[m & (HCE_CLOCK_RING - 1)].tap[2];
    for (k = 0; k < 4; k++)
        if (lanes->delay[k] != 0)
            lanes_bad++;
    CHECK(lanes_bad == 0, "lanes of the commit clock clamp to 0");
    CHECK(hce_md->tap[2].delay == 0, "state clamps to 0, not wrapped");
    for (s = (int64_t)time; s < (int64_t)time + 400; s++)
        if (!near16(cap_i[0][s], x_sample(0, s, 0)))
            bad++;
    CHECK(bad == 0, "%d samples not at delay 0", bad);
    CHECK(near16(cap_i[0][time - 1], x_sample(0, (int64_t)time - 1 - 4000, 0)), "old delay before");
    CHECK(rd_bit(A_CLAMP, 2) == 1 && rd_bit(A_CLAMP, 0) == 0, "CLAMP bit of tap 2");
    CHECK(rd_bit(A_STATUS, HCE_ST_CLAMP) == 1, "STATUS CLAMP");

    /* Clearing STATUS leaves the per-tap bit, and the clamp sets it again */
    CHECK(wr(A_STATUS, 1u << HCE_ST_CLAMP) == OKAY, "clear STATUS CLAMP");
    CHECK(rd_bit(A_CLAMP, 2) == 1, "per-tap bit independent");
    run_to(clk + 20);
    CHECK(rd_bit(A_STATUS, HCE_ST_CLAMP) == 1, "still clamping");

    /* Rate zero stops the clamp, then the flags clear for good */
    r = tap_record(LD_RATE, 0, 0, 0);
    stage(2, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1u << 2) == OKAY, "rate 0");
    run_to((int64_t)time / 4 + 20);
    CHECK(wr(A_CLAMP, 0xFFF) == OKAY && wr(A_STATUS, 0x7FF) == OKAY, "clear");
    run_to(clk + 20);
    CHECK(rd_value(A_CLAMP) == 0 && rd_bit(A_STATUS, HCE_ST_CLAMP) == 0, "no clamp at rate 0");

    /* Upper bound with the most positive rate */
    r = tap_record(LD_DELAY | LD_RATE, HCE_DMAX - 3 * (INT64_C(1) << 31), INT32_MAX, 0);
    stage(2, &r);
    time = next_ctrl_lead() + 1;
    CHECK(commit(time, 1u << 2) == OKAY, "near the top");
    run_to((int64_t)time / 4 + 3);
    lanes = &hce_md->clock[((int64_t)time / 4) & (HCE_CLOCK_RING - 1)].tap[2];
    CHECK(lanes->delay[1] == HCE_DMAX - 3 * (INT64_C(1) << 31), "lane 1 loaded");
    CHECK(lanes->delay[2] == HCE_DMAX - 3 * (INT64_C(1) << 31) + INT32_MAX, "lane 2 below the top");
    CHECK(lanes->delay[3] == HCE_DMAX - 3 * (INT64_C(1) << 31) + 2 * (int64_t)INT32_MAX, "lane 3 below the top");
    CHECK(hce_md->tap[2].delay == HCE_DMAX, "state clamps at DMAX");
    run_to(clk + 30);
    CHECK(rd_bit(A_CLAMP, 2) == 1, "CLAMP at the top");
}

/* ----------------------------------------------------------------------------
 * Rate-only commit keeps the delay continuous
 * ---------------------------------------------------------------------------- */
static void test_continuity(void)
{
    struct rec r;
    uint64_t time;
    int64_t m, base;
    const int64_t rate = 1000000, rate2 = -3000000;
    const struct hce_lanes *lanes;

    test_name = "continuity";
    start(HCE_MODEL_DUPLEX);
    run_to(10);
    base = 100 * ONE_SAMPLE;
    r = tap_record(LD_DELAY | LD_RATE | LD_PHASE | LD_FREQ, base, (int32_t)rate, 0);
    r.w[5] = 1000;
    stage(0, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1) == OKAY, "start");

    r = tap_record(LD_RATE | LD_FREQ, 0, (int32_t)rate2, 0);
    r.w[5] = (uint32_t)-7;
    stage(0, &r);
    run_to(clk + 20);
    CHECK(commit(time + 402, 1) == OKAY, "rate change at lane 2");
    run_to((int64_t)(time + 402) / 4 + 3);

    m = (int64_t)(time + 402) / 4;
    lanes = &hce_md->clock[m & (HCE_CLOCK_RING - 1)].tap[0];
    CHECK(lanes->delay[0] == base + 400 * rate && lanes->delay[1] == base + 401 * rate, "old lanes");
    CHECK(lanes->delay[2] == base + 402 * rate, "base lane continuous");
    CHECK(lanes->delay[3] == base + 402 * rate + rate2, "new rate from the base lane");
    CHECK(lanes->phase[2] == 402u * 1000u && lanes->phase[3] == 402u * 1000u - 7u, "phase continuous");
    lanes = &hce_md->clock[(m + 1) & (HCE_CLOCK_RING - 1)].tap[0];
    CHECK(lanes->delay[0] == base + 402 * rate + 2 * rate2, "state after the clock");
}

/* ----------------------------------------------------------------------------
 * Output settings timing
 * ---------------------------------------------------------------------------- */
static void test_settings(void)
{
    struct rec r;
    uint64_t time;
    int64_t k, m;
    int32_t before, after, plain;

    test_name = "settings";
    start(HCE_MODEL_DUPLEX);
    input_mode = INPUT_CONST;
    input_level = 1001;
    run_to(10);
    r = tap_record(LD_ALL | ENABLE, 0, 0, UNITY);
    stage(0, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1) == OKAY, "commit");
    run_out((int64_t)time + 100);

    CHECK(wr(A_ATTEN, 0x4000) == OKAY, "ATTEN half");
    k = clk;
    CHECK(wr(A_OUT_CTRL + 0x40, 1) == OKAY, "output 1 offset binary");
    run_to(clk + HCE_LATENCY + 20);

    m = k + HCE_LAT_SETTING - HCE_LATENCY;
    before = cap_i[0][4 * m - 1];
    after = cap_i[0][4 * m];
    CHECK(abs(before - 16016) <= 1, "unity before %d", before);
    CHECK(after == rnd_int((int64_t)before * 0x4000, 15), "half from launch k + 8 (%d)", after);
    plain = cap_i[1][4 * m + 3];
    CHECK(abs(plain - 16016) <= 1, "output 1 two's complement up to launch k + 8 (%d)", plain);
    CHECK(cap_i[1][4 * m + 4] == plain + 32768 && cap_q[1][4 * m + 4] == 32768,
          "output 1 offset binary from launch k + 9");
    CHECK(cap_q[1][4 * m + 3] == 0, "zero Q in two's complement");
    CHECK(rd_value(A_ATTEN + 0x40) == 0x8000, "output 1 ATTEN untouched");
}

/* ----------------------------------------------------------------------------
 * Trigger and interrupt
 * ---------------------------------------------------------------------------- */
static void test_trigger_irq(void)
{
    uint32_t data, mask;
    int64_t k;
    int irq_early, irq_mid, irq_late;

    test_name = "trigger and irq";
    start(HCE_MODEL_DUPLEX);
    run_to(100);
    CHECK(wr(A_IRQ_EN, 1u << HCE_ST_TRIG) == OKAY, "IRQ_EN");
    run_to(120);
    k = clk;
    hce_model_trigger(k);
    irq_early = hce_model_irq(k + HCE_IRQ_READ_LAG - 1);
    run_to(k + 1);
    CHECK(rd(A_TRIG_LO, &data, &mask) == OKAY && mask != 0xFFFFFFFFu, "TRIG_LO undecided in the window");
    irq_mid = hce_model_irq(k + HCE_IRQ_READ_LAG + 1);
    run_to(k + HCE_WINDOW_TRIGGER + HCE_IRQ_READ_LAG);
    irq_late = hce_model_irq(clk);
    CHECK(irq_early == 0, "irq low before the trigger");
    CHECK(irq_mid == -1, "irq either inside the window");
    CHECK(irq_late == 1, "irq high after the window");
    CHECK(rd(A_TRIG_LO, &data, &mask) == OKAY && data == 4 * (uint32_t)k && mask == 0xFFFFFFFFu, "TRIG_LO");
    CHECK(rd_value(A_TRIG_HI) == 0, "TRIG_HI");
    CHECK(rd_bit(A_STATUS, HCE_ST_TRIG) == 1, "TRIG flag");

    /* A clear at k shows on the line at k + 5 */
    CHECK(wr(A_STATUS, 1u << HCE_ST_TRIG) == OKAY, "clear TRIG");
    k = clk;
    run_to(k + 5);
    CHECK(hce_model_irq(k + 4) == 1, "irq high four clocks after the clear");
    CHECK(hce_model_irq(k + 5) == 0, "irq low five clocks after the clear");

    /* IRQ_EN acts two clocks after its write */
    CHECK(wr(A_IRQ_EN, 0) == OKAY, "disable");
    run_to(clk + 1);
    hce_model_trigger(clk);
    run_to(clk + 20);
    CHECK(hce_model_irq(clk) == 0, "masked flag gives no irq");
    CHECK(wr(A_IRQ_EN, 1u << HCE_ST_TRIG) == OKAY, "enable with the flag set");
    k = clk;
    run_to(k + 2);
    CHECK(hce_model_irq(k + 1) == 0, "irq low one clock after IRQ_EN set");
    CHECK(hce_model_irq(k + 2) == 1, "irq two clocks after IRQ_EN set");
}

/* ----------------------------------------------------------------------------
 * Interrupt for an event cleared in its own clock
 * ---------------------------------------------------------------------------- */
#define TRACE_BEFORE  7
#define TRACE_AFTER   23

/* Clock offsets from the event clock */
struct clear_case {
    int64_t clear;
    int     seen[3];
    int64_t rise;
    int64_t fall;
};

static const struct clear_case exact_cases[] = {
    {  0, { 0, 0, 0 }, 0, 0 },
    { -1, { 0, 1, 1 }, 4, TRACE_AFTER + 1 },
    {  1, { 0, 1, 0 }, 4, 6 },
};

/* STATUS bit read in clocks first to last, each read after the W1C clear
 * of the bit when that is accepted in the same clock */
static void read_with_clear(int bit, int64_t clear, int64_t first, int64_t last, int *seen)
{
    int64_t c;

    run_to(first - 1);
    for (c = first; c <= last; c++) {
        if (c == clear)
            wr(A_STATUS, 1u << bit);
        else
            run_to(c);
        seen[c - first] = rd_bit_same_clock(A_STATUS, bit);
    }
}

static void check_clear_cases(int64_t (*setup)(void), int bit)
{
    const struct clear_case *cc;
    int64_t event, off;
    int seen[3];
    size_t i;

    for (i = 0; i < sizeof exact_cases / sizeof exact_cases[0]; i++) {
        cc = &exact_cases[i];
        event = setup();
        trace_irq(event - TRACE_BEFORE, event + TRACE_AFTER);
        expect_irq(event + cc->rise, event + cc->fall - 1, 1);
        read_with_clear(bit, event + cc->clear, event - 1, event + 1, seen);
        run_to(event + TRACE_AFTER + 1);

        CHECK(seen[0] == cc->seen[0] && seen[1] == cc->seen[1] && seen[2] == cc->seen[2],
              "clear at %lld: reads at %lld to %lld see %d %d %d", (long long)(event + cc->clear),
              (long long)(event - 1), (long long)(event + 1), seen[0], seen[1], seen[2]);
        off = trace_off();
        CHECK(off < 0, "clear at %lld: irq %d at clock %lld", (long long)(event + cc->clear),
              trace_at(off), (long long)off);
    }
}

/* Tap 0 committed at sample 230, lane 2 of clock 57 */
static int64_t commit_event(void)
{
    struct rec r;

    start(HCE_MODEL_DUPLEX);
    run_to(10);
    CHECK(wr(A_IRQ_EN, 1u << HCE_ST_COMMIT) == OKAY, "IRQ_EN");
    r = tap_record(LD_ALL | ENABLE, 3 * ONE_SAMPLE, 0, UNITY);
    stage(0, &r);
    CHECK(commit(230, 1) == OKAY, "commit at sample 230");
    return 230 / 4;
}

/* Single late group, completing at its limit S0 + S_MIN */
static int64_t late_event(void)
{
    struct rec r;
    int64_t s0;

    start(HCE_MODEL_DUPLEX);
    hce_model_set_playback(1);
    run_to(10);
    CHECK(wr(A_IRQ_EN, 1u << HCE_ST_LATE) == OKAY, "IRQ_EN");
    r = group_record(0, LD_ALL | ENABLE | LAST_GROUP | LAST_SCENARIO, 10 * ONE_SAMPLE, 64);
    scenario(0, &r);
    CHECK(wr(A_BANK0_ARM, 1) == OKAY && wr(A_PLAY_CTRL, 1) == OKAY, "arm and start");
    s0 = 4 * clk;
    return (s0 + HCE_S_MIN) / 4;
}

static void test_irq_commit_cleared(void)
{
    test_name = "irq of a cleared COMMIT";
    check_clear_cases(commit_event, HCE_ST_COMMIT);
    run_out(300);
    CHECK(near16(cap_i[0][230], x_sample(0, 227, 0)) && cap_i[0][229] == 0, "commit took effect at 230");
}

static void test_irq_late_cleared(void)
{
    test_name = "irq of a cleared LATE";
    check_clear_cases(late_event, HCE_ST_LATE);
    CHECK(rd_bit(A_STATUS, HCE_ST_PLAY_END) == 1 && rd_bit(A_SEQ_STATE, 2) == 0, "playback ended");
    hce_model_set_playback(0);
}

/* Twelve taps in phase on an impulse saturate one DAC word, returned as the
 * clock of its launch */
static int64_t sat_event(void)
{
    struct rec r;
    uint64_t time;
    int t;

    start(HCE_MODEL_DUPLEX);
    input_mode = INPUT_IMPULSE;
    input_level = 2047;
    impulse_at = -1;
    run_to(10);
    CHECK(wr(A_IRQ_EN, 1u << HCE_ST_SAT) == OKAY, "IRQ_EN");
    for (t = 0; t < HCE_TAPS; t++) {
        r = tap_record(LD_ALL | ENABLE, 2 * ONE_SAMPLE, 0, UNITY);
        stage(t, &r);
    }
    time = next_ctrl_lead();
    CHECK(commit(time, HCE_TAP_MASK) == OKAY, "twelve taps");
    impulse_at = (int64_t)time + 101;
    return (impulse_at + 2) / 4 + HCE_LATENCY;
}

static void test_irq_sat_cleared(void)
{
    int64_t launch, sample, s, off, clear;
    int saturated = 0, high, missing;
    uint32_t data, mask;

    test_name = "irq of a cleared SAT";

    /* No clear */
    launch = sat_event();
    sample = impulse_at + 2;
    trace_irq(launch - 8, launch + 20);
    expect_irq(launch, launch + 7, -1);
    expect_irq(launch + 8, launch + 20, 1);
    run_to(launch - 6);
    CHECK(rd_bit(A_STATUS, HCE_ST_SAT) == 0, "SAT not seen before the earliest clock");
    run_to(launch + 3);
    CHECK(rd_bit(A_STATUS, HCE_ST_SAT) == 1, "SAT seen at the latest clock");
    run_to(launch + 21);
    off = trace_off();
    CHECK(off < 0, "no clear: irq %d at clock %lld", trace_at(off), (long long)off);
    run_out(sample + 100);
    for (s = sample - 100; s < sample + 100; s++)
        if (cap_i[0][s] == 32767 || cap_i[0][s] == -32768)
            saturated++;
    CHECK(saturated == 1 && cap_i[0][sample] == 32767, "one saturated sample (%d)", saturated);
    CHECK(rd(A_SAT_I, &data, &mask) == OKAY && data == 1 && mask == 0xFFFFFFFFu, "SAT_I counts it");

    /* Clear at the earliest clock: a read there sees nothing, later ones may */
    launch = sat_event();
    trace_irq(launch - 8, launch + 20);
    expect_irq(launch + 1, launch + 20, -1);
    run_to(launch - 5);
    CHECK(wr(A_STATUS, 1u << HCE_ST_SAT) == OKAY, "clear");
    CHECK(rd_bit_same_clock(A_STATUS, HCE_ST_SAT) == 0, "read with the earliest clear");
    run_to(launch + 21);
    off = trace_off();
    CHECK(off < 0, "clear at the earliest clock: irq %d at clock %lld", trace_at(off), (long long)off);

    /* Clear at the latest clock */
    launch = sat_event();
    trace_irq(launch - 8, launch + 20);
    expect_irq(launch, launch + 8, -1);
    run_to(launch + 2);
    CHECK(rd_bit(A_STATUS, HCE_ST_SAT) == -1, "read inside the window");
    CHECK(wr(A_STATUS, 1u << HCE_ST_SAT) == OKAY, "clear");
    CHECK(rd_bit_same_clock(A_STATUS, HCE_ST_SAT) == 0 && rd_bit(A_STATUS, HCE_ST_SAT) == 0,
          "reads with and after the latest clear");
    run_to(launch + 21);
    off = trace_off();
    CHECK(off < 0, "clear at the latest clock: irq %d at clock %lld", trace_at(off), (long long)off);

    /* A clear anywhere in the window may have taken the event, so the line
     * is never required high */
    for (clear = -4; clear <= 4; clear++) {
        launch = sat_event();
        trace_irq(launch - 8, launch + 20);
        run_to(launch + clear - 1);
        wr(A_STATUS, 1u << HCE_ST_SAT);
        run_to(launch + 21);
        high = 0;
        missing = 0;
        for (s = launch - 8; s <= launch + 20; s++) {
            high += trace_at(s) == 1;
            missing += trace_at(s) == NOT_ASKED;
        }
        CHECK(high == 0 && missing == 0 && trace_at(launch - 1) == 0,
              "clear at launch %+lld: %d clocks high", (long long)clear, high);
    }
}

/* ----------------------------------------------------------------------------
 * Array build offsets
 * ---------------------------------------------------------------------------- */
static void test_array(void)
{
    struct rec r;
    uint64_t time;
    int64_t s;
    int bad0 = 0, bad1 = 0, bad2 = 0;
    uint32_t data, mask;

    test_name = "array";
    start(HCE_MODEL_ARRAY);
    run_to(10);
    CHECK(rd(A_CONFIG, &data, &mask) == OKAY && (data & 0xF) == 1, "CONFIG build");

    r = tap_record(LD_ALL | ENABLE, 10 * ONE_SAMPLE, 0, UNITY);
    r.w[10] = 0;
    r.w[11] = 0x30000;
    r.w[12] = 0x4000u << 16;
    stage(0, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1) == OKAY, "commit");
    run_out((int64_t)time + 600);

    /* Output 1 delayed by 3 more samples and turned a quarter */
    for (s = (int64_t)time; s < (int64_t)time + 600; s++) {
        if (!near16(cap_i[0][s], x_sample(0, s - 10, 0)) || !near16(cap_q[0][s], x_sample(0, s - 10, 1)))
            bad0++;
        if (!near16(cap_i[1][s], -x_sample(0, s - 13, 1)) || !near16(cap_q[1][s], x_sample(0, s - 13, 0)))
            bad1++;
    }
    CHECK(bad0 == 0, "%d output 0 samples off", bad0);
    CHECK(bad1 == 0, "%d output 1 samples off", bad1);

    /* Offsets above 8.0 are taken as 8.0 */
    r = tap_record(LD_OFFSET, 0, 0, 0);
    r.w[10] = 0xFFFFF;
    r.w[11] = 0x80001;
    stage(0, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1) == OKAY, "offset commit");
    run_out((int64_t)time + 300);
    for (s = (int64_t)time; s < (int64_t)time + 300; s++)
        if (!near16(cap_i[0][s], x_sample(0, s - 18, 0)) || !near16(cap_i[1][s], x_sample(0, s - 18, 0)))
            bad2++;
    CHECK(bad2 == 0, "%d samples off with offsets at 8.0", bad2);

    /* The Duplex build ignores LD_OFFSET */
    start(HCE_MODEL_DUPLEX);
    run_to(10);
    r = tap_record(LD_ALL | ENABLE, 10 * ONE_SAMPLE, 0, UNITY);
    r.w[10] = 0x30000;
    r.w[12] = 0x4000u;
    stage(0, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1) == OKAY, "duplex commit");
    run_out((int64_t)time + 100);
    CHECK(near16(cap_i[0][time + 50], x_sample(0, (int64_t)time + 50 - 10, 0)), "duplex ignores offsets");
}

/* ----------------------------------------------------------------------------
 * Scenario playback
 * ---------------------------------------------------------------------------- */
static void test_playback_interim(void)
{
    uint32_t data, mask;

    test_name = "playback not built";
    start(HCE_MODEL_DUPLEX);
    hce_model_set_playback(0);
    run_to(10);
    CHECK(wr(A_PLAY_CTRL, 1) == SLVERR, "PLAY_CTRL refused");
    CHECK(rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 1, "PROG_ERR");
    CHECK(wr(A_STATUS, 0x7FF) == OKAY, "clear");
    CHECK(wr(A_SCEN + 0x40, 5) == SLVERR && rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 1, "RAM write refused");
    CHECK(wr(A_STATUS, 0x7FF) == OKAY, "clear");
    CHECK(rd(A_SCEN, &data, &mask) == SLVERR, "RAM read refused");
    CHECK(rd(A_START_LO, &data, &mask) == SLVERR, "START_LO refused");
    CHECK(rd_bit(A_STATUS, HCE_ST_PROG_ERR) == -1, "whether a read sets PROG_ERR is open");
    run_to(clk + 2);
    CHECK(wr(A_STATUS, 0x7FF) == OKAY, "clear");
    CHECK(rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 0, "cleared");
    CHECK(rd(A_SEQ_STATE, &data, &mask) == OKAY && data == 0, "SEQ_STATE still mapped");
    CHECK(wr(A_STAGE, 1) == OKAY, "staging still writable");
}

static void test_playback(void)
{
    struct rec r;
    int64_t k, s0, g1, g2;
    uint32_t data, mask;
    int bad = 0, resp;
    int64_t s;

    test_name = "playback";
    start(HCE_MODEL_DUPLEX);
    hce_model_set_playback(1);
    run_to(10);

    /* Arming checks */
    r = group_record(0, LD_ALL | ENABLE, 10 * ONE_SAMPLE, 256);
    scenario(0, &r);
    CHECK(wr(A_BANK0_ARM, 1) == SLVERR, "record 0 without LAST_GROUP");
    r.w[0] |= LAST_GROUP;
    scenario(0, &r);
    r = group_record(0, LD_DELAY | LAST_GROUP | LAST_SCENARIO, 20 * ONE_SAMPLE, 512);
    scenario(1, &r);
    CHECK(wr(A_BANK0_ARM, 0) == SLVERR, "count 0");
    CHECK(wr(A_BANK0_ARM, 129) == SLVERR, "count 129");
    CHECK(wr(A_PLAY_CTRL, 1) == SLVERR, "start without bank 0");
    CHECK(wr(A_STATUS, 0x7FF) == OKAY, "clear");
    CHECK(wr(A_BANK0_ARM, 2) == OKAY, "arm bank 0");
    CHECK(wr(A_BANK0_ARM, 2) == SLVERR, "arm twice");
    CHECK(wr(A_SCEN + 0x40 * 5, 1) == SLVERR, "write to an owned bank");
    CHECK(wr(A_SCEN + 0x40 * 130, 1) == OKAY, "write to bank 1");
    resp = rd(A_SEQ_STATE, &data, &mask);
    CHECK(resp == OKAY && data == 0x10 && mask == 0xFFFFFFFFu,
          "bank 0 owned (%02x/%08x)", data, mask);
    CHECK(rd(A_SCEN + 0x40 * 0 + 4 * 14, &data, &mask) == OKAY && data == 256 && mask == 0xFFFFFFFFu,
          "RAM read back");
    CHECK(rd(A_SCEN + 0x40 * 200, &data, &mask) == OKAY && mask == 0, "unwritten RAM undecided");

    /* Pending host commit makes start busy */
    CHECK(commit(next_ctrl_lead() + 400, 0) == OKAY, "host commit");
    CHECK(wr(A_PLAY_CTRL, 1) == SLVERR && rd_bit(A_STATUS, HCE_ST_BUSY) == 1, "start busy");
    run_to(clk + 120);
    CHECK(wr(A_STATUS, 0x7FF) == OKAY, "clear");

    /* Start and the two groups */
    CHECK(wr(A_STAGE, 0x7F) == OKAY, "staging before start");
    CHECK(wr(A_PLAY_CTRL, 1) == OKAY, "start");
    k = clk;
    s0 = 4 * k;
    CHECK(rd_value(A_STAGE) == 0, "start clears the staging set");
    CHECK(rd_value(A_START_LO) == (uint32_t)s0, "START_LO");
    CHECK(wr(A_STAGE, 1) == SLVERR, "staging write while running");
    CHECK(commit(next_ctrl_lead() + 4000, 1) == SLVERR, "host commit while running");
    CHECK(wr(A_PLAY_CTRL, 1) == SLVERR, "start while running");
    CHECK(rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 1 && rd_bit(A_STATUS, HCE_ST_BUSY) == 0, "PROG_ERR only");
    resp = rd(A_SEQ_STATE, &data, &mask);
    CHECK(resp == OKAY && (data & 0x17) == 0x14 && (mask & 0x37) == 0x37,
          "running (%02x/%08x)", data, mask);

    g1 = s0 + 256;
    g2 = s0 + 512;
    run_out(g2 + 300);
    run_to(g2 / 4 + 1);
    for (s = g1 - 20; s < g2 + 300; s++) {
        int32_t expect = s < g1 ? 0 : 16 * x_sample(0, s - (s < g2 ? 10 : 20), 0);
        if (abs(cap_i[0][s] - expect) > 1)
            bad++;
    }
    CHECK(bad == 0, "%d samples off the scenario", bad);
    CHECK(rd_bit(A_STATUS, HCE_ST_PLAY_END) == 1, "PLAY_END");
    CHECK(rd_bit(A_STATUS, HCE_ST_BANK0_FREE) == 1, "BANK0_FREE");
    CHECK(rd_bit(A_STATUS, HCE_ST_BANK1_FREE) == 0, "no BANK1_FREE");
    CHECK(rd_bit(A_STATUS, HCE_ST_COMMIT) == 1, "groups set COMMIT");
    CHECK(rd_bit(A_STATUS, HCE_ST_LATE) == 0, "no LATE");
    CHECK(rd(A_SEQ_STATE, &data, &mask) == OKAY && data == 0 && mask == 0xFFFFFFFFu, "idle again");
    CHECK(wr(A_SCEN + 0x40 * 5, 1) == OKAY, "bank 0 back with the host");
}

static void test_playback_late(void)
{
    struct rec r;
    int64_t s0;
    int64_t s;
    int bad = 0;

    test_name = "playback lateness";
    start(HCE_MODEL_DUPLEX);
    hce_model_set_playback(1);
    run_to(10);

    /* Offsets 64 and 200 are late (limits 128 and 256), 400 is on time (limit 384) */
    r = group_record(0, LD_ALL | ENABLE | LAST_GROUP, 10 * ONE_SAMPLE, 64);
    scenario(0, &r);
    r = group_record(0, LD_ALL | ENABLE | LAST_GROUP, 11 * ONE_SAMPLE, 200);
    scenario(1, &r);
    r = group_record(0, LD_ALL | ENABLE | LAST_GROUP, 12 * ONE_SAMPLE, 400);
    scenario(2, &r);
    CHECK(wr(A_BANK0_ARM, 3) == OKAY, "arm");
    CHECK(wr(A_PLAY_CTRL, 1) == OKAY, "start");
    s0 = 4 * clk;

    run_to((s0 + 128) / 4 - 2);
    CHECK(rd_bit(A_STATUS, HCE_ST_LATE) == 0, "no LATE before the limit");
    CHECK(rd_bit(A_STATUS, HCE_ST_LATE) == 1 && clk == (s0 + 128) / 4, "LATE at the limit");
    run_out(s0 + 600);
    run_to(clk + 20);
    for (s = s0; s < s0 + 600; s++) {
        int32_t expect = s < s0 + 400 ? 0 : 16 * x_sample(0, s - 12, 0);
        if (abs(cap_i[0][s] - expect) > 1)
            bad++;
    }
    CHECK(bad == 0, "%d samples off: late groups must not apply", bad);
    CHECK(rd_bit(A_STATUS, HCE_ST_UNDERRUN) == 1, "UNDERRUN at the end of bank 0");
    CHECK(rd_bit(A_STATUS, HCE_ST_BANK0_FREE) == 1, "BANK0_FREE");
    CHECK(rd_bit(A_SEQ_STATE, 2) == 0, "playback ended");
}

/* A late group is kept by a stop only when its limit, where it completes,
 * is inside the stop's lead; its own time does not decide */
static void test_playback_stop_late(void)
{
    static const struct {
        int time;
        int limit;
        int late;
    } cases[] = {
        { -2, -1, 1 }, { -60, -1, 1 }, { -1, 0, 0 }, { -1, 30, 0 },
        { -40, 1, 0 }, { 0, 20, 0 }, { 1, 20, 0 },
    };
    struct rec r;
    int64_t s0, k, lead, limit;
    unsigned i;

    test_name = "stop and a late group";
    for (i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        start(HCE_MODEL_DUPLEX);
        hce_model_set_playback(1);
        run_to(10);

        /* Stop at S0 / 4 + 60, lead boundary S0 + 304 */
        r = group_record(0, LD_ALL | ENABLE | LAST_GROUP, 10 * ONE_SAMPLE,
                         (uint64_t)(176 + cases[i].limit));
        scenario(0, &r);
        r = group_record(1, LD_ALL | ENABLE | LAST_GROUP, 20 * ONE_SAMPLE,
                         (uint64_t)(304 + cases[i].time));
        scenario(1, &r);
        r = group_record(2, LD_ALL | ENABLE | LAST_GROUP | LAST_SCENARIO, 30 * ONE_SAMPLE, 2000);
        scenario(2, &r);
        CHECK(wr(A_BANK0_ARM, 3) == OKAY && wr(A_STATUS, 0x7FF) == OKAY, "arm");
        CHECK(wr(A_PLAY_CTRL, 1) == OKAY, "start");
        s0 = 4 * clk;
        run_to(s0 / 4 + 59);
        CHECK(wr(A_PLAY_CTRL, 4) == OKAY, "stop");
        k = clk;
        lead = 4 * k + HCE_COMMIT_LEAD;
        limit = s0 + 176 + cases[i].limit + HCE_S_MIN;
        CHECK(lead == s0 + 304 && limit - lead == cases[i].limit, "case %u placed", i);

        if (cases[i].late) {
            run_to(limit / 4 - 2);
            CHECK(rd_bit(A_STATUS, HCE_ST_LATE) == 0, "case %u: no LATE before the limit", i);
            CHECK(rd_bit(A_STATUS, HCE_ST_LATE) == 1 && clk == limit / 4,
                  "case %u: LATE at the limit", i);
        }
        run_to(k + 60);
        CHECK(rd_bit(A_STATUS, HCE_ST_LATE) == cases[i].late,
              "case %u: time %d and limit %d from the lead, LATE %d", i, cases[i].time,
              cases[i].limit, cases[i].late);
        CHECK(rd_value(A_STATUS) == ((1u << HCE_ST_COMMIT) | (1u << HCE_ST_BANK0_FREE)
                                     | (uint32_t)cases[i].late << HCE_ST_LATE),
              "case %u: STATUS", i);
        CHECK(rd_value(A_SEQ_STATE) == 0, "case %u: idle", i);
    }
}

static void test_playback_banks(void)
{
    struct rec r;
    int64_t s0, s, k;
    uint32_t data, mask;
    int i, bad = 0;

    test_name = "playback banks";
    start(HCE_MODEL_DUPLEX);
    hce_model_set_playback(1);
    run_to(10);

    /* Bank 0 with one group, bank 1 with one group ending the scenario */
    r = group_record(0, LD_ALL | ENABLE | LAST_GROUP, 5 * ONE_SAMPLE, 200);
    scenario(0, &r);
    r = group_record(0, LD_DELAY | LAST_GROUP | LAST_SCENARIO, 7 * ONE_SAMPLE, 1000);
    scenario(128, &r);
    CHECK(wr(A_BANK0_ARM, 1) == OKAY && wr(A_BANK1_ARM, 1) == OKAY, "arm both");
    CHECK(wr(A_PLAY_CTRL, 1) == OKAY, "start");
    s0 = 4 * clk;
    run_out(s0 + 1300);
    run_to(clk + 20);
    for (s = s0 + 200; s < s0 + 1300; s++)
        if (abs(cap_i[0][s] - 16 * x_sample(0, s - (s < s0 + 1000 ? 5 : 7), 0)) > 1)
            bad++;
    CHECK(bad == 0, "%d samples off across banks", bad);
    CHECK(rd_bit(A_STATUS, HCE_ST_BANK0_FREE) == 1 && rd_bit(A_STATUS, HCE_ST_BANK1_FREE) == 1, "both free");
    CHECK(rd_bit(A_STATUS, HCE_ST_PLAY_END) == 1 && rd_bit(A_STATUS, HCE_ST_UNDERRUN) == 0, "end");

    /* A group of 13 records is a programming error */
    CHECK(wr(A_STATUS, 0x7FF) == OKAY, "clear");
    for (i = 0; i < 13; i++) {
        r = group_record(i % 12, LD_GAIN | (i == 12 ? LAST_GROUP : 0), 0, 400);
        scenario(i, &r);
    }
    CHECK(wr(A_BANK0_ARM, 13) == OKAY, "arm 13 records");
    CHECK(wr(A_PLAY_CTRL, 1) == OKAY, "start");
    k = clk;
    CHECK(rd_bit(A_SEQ_STATE, 2) == 1, "running");
    run_to(k + HCE_FIRST_GROUP_CHECK - 2);
    CHECK(rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 0, "no PROG_ERR before the first-group check");
    CHECK(rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 1 && clk == k + HCE_FIRST_GROUP_CHECK,
          "PROG_ERR for the long group at S0 / 4 + 16");
    CHECK(rd_bit(A_STATUS, HCE_ST_BANK0_FREE) == 1, "bank 0 returned");
    CHECK(rd_bit(A_SEQ_STATE, 2) == 0, "stopped");
    CHECK(commit(next_ctrl_lead() + 400, 0) == OKAY, "no busy window after an error end");
    CHECK(wr(A_COMMIT_CTRL, 0x80000000u) == OKAY, "cancel");

    /* Stop drops a group outside the lead and frees both banks */
    CHECK(wr(A_STATUS, 0x7FF) == OKAY, "clear");
    r = group_record(0, LD_DELAY | LAST_GROUP, 30 * ONE_SAMPLE, 2000);
    scenario(0, &r);
    CHECK(wr(A_BANK0_ARM, 1) == OKAY && wr(A_BANK1_ARM, 1) == OKAY, "arm both");
    CHECK(wr(A_PLAY_CTRL, 1) == OKAY, "start");
    s0 = 4 * clk;
    run_to(clk + 10);
    CHECK(wr(A_PLAY_CTRL, 4) == OKAY, "stop");
    k = clk;
    CHECK(rd_bit(A_STATUS, HCE_ST_BANK0_FREE) == 1 && rd_bit(A_SEQ_STATE, 2) == 0,
          "stopped and bank 0 free in the next clock");
    CHECK(wr(A_COMMIT_LO, (uint32_t)(4 * (k + 100))) == OKAY && wr(A_COMMIT_HI, 0) == OKAY,
          "commit time");
    run_to(k + HCE_STOP_BUSY - 1);
    CHECK(wr(A_COMMIT_CTRL, 1) == SLVERR && rd_bit(A_STATUS, HCE_ST_BUSY) == 1,
          "commit 15 clocks after a stop is busy");
    CHECK(wr(A_COMMIT_CTRL, 1) == OKAY, "commit 16 clocks after a stop");
    CHECK(wr(A_COMMIT_CTRL, 0x80000000u) == OKAY && rd_bit(A_SEQ_STATE, 0) == 0, "cancelled");
    CHECK(wr(A_STATUS, 1u << HCE_ST_BUSY) == OKAY, "clear BUSY");
    run_out(s0 + 2100);
    run_to(clk + 10);
    CHECK(near16(cap_i[0][s0 + 2050], x_sample(0, s0 + 2050 - 7, 0)), "dropped group not applied");
    CHECK(rd_bit(A_STATUS, HCE_ST_BANK0_FREE) == 1 && rd_bit(A_STATUS, HCE_ST_BANK1_FREE) == 1, "stop frees");
    CHECK(rd_bit(A_STATUS, HCE_ST_COMMIT) == 0, "no COMMIT");

    /* Arm for trigger */
    CHECK(wr(A_BANK0_ARM, 1) == OKAY, "arm bank 0");
    CHECK(wr(A_PLAY_CTRL, 2) == OKAY, "arm for trigger");
    CHECK(rd_bit(A_SEQ_STATE, 1) == 1 && rd_bit(A_SEQ_STATE, 2) == 0, "armed");
    run_to(clk + 50);
    hce_model_trigger(clk);
    s0 = 4 * clk;
    CHECK(rd_bit(A_SEQ_STATE, 2) == 1, "running in the clock after the trigger");
    CHECK(rd_value(A_START_LO) == (uint32_t)s0, "S0 is the trigger time");
    CHECK(wr(A_PLAY_CTRL, 4) == OKAY, "stop of running playback");
    k = clk;
    CHECK(wr(A_BANK0_ARM, 1) == SLVERR && rd_bit(A_STATUS, HCE_ST_BUSY) == 1
          && rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 0, "bank arming held after the stop");
    CHECK(wr(A_SCEN + 4, 1) == SLVERR && wr(A_STAGE, 1) == SLVERR && wr(A_PLAY_CTRL, 2) == SLVERR
          && rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 0, "RAM, staging and arm writes held as busy");
    CHECK(wr(A_STATUS, 1u << HCE_ST_BUSY) == OKAY && wr_strobe(A_STAGE, 1, 0x3) == SLVERR
          && rd_bit(A_STATUS, HCE_ST_BUSY) == 0, "a partial strobe in the hold sets no flag");
    CHECK(wr(A_COMMIT_CTRL, 0x80000000u) == OKAY && wr(A_PLAY_CTRL, 4) == OKAY
          && wr(A_IRQ_EN, 0) == OKAY, "cancel, stop and register writes not held");
    CHECK(rd(A_STAGE, &data, &mask) == OKAY && mask == 0, "staging read undefined in the hold");
    run_to(k + HCE_STOP_BUSY - 1);
    CHECK(wr(A_BANK0_ARM, 1) == SLVERR && clk == k + HCE_STOP_BUSY, "held at the last clock");
    CHECK(wr(A_BANK0_ARM, 1) == OKAY && wr(A_PLAY_CTRL, 2) == OKAY, "armed again");
    CHECK(rd(A_STAGE, &data, &mask) == OKAY && mask == 0, "staging read undefined while armed");
    run_to(clk + 20);
    CHECK(wr(A_PLAY_CTRL, 4) == OKAY, "stop of armed playback");
    CHECK(wr(A_BANK0_ARM, 1) == OKAY && wr(A_PLAY_CTRL, 2) == OKAY,
          "no busy window after disarming");
    run_to(clk + 30);
    hce_model_trigger(clk);
    s0 = 4 * clk;
    run_to(clk + 5);
    run_out(s0 + 2100);
    CHECK(near16(cap_i[0][s0 + 2050], x_sample(0, s0 + 2050 - 30, 0)), "group at S0 + offset");
    CHECK(near16(cap_i[0][s0 + 1990], x_sample(0, s0 + 1990 - 7, 0)), "old delay before");
}

/* ----------------------------------------------------------------------------
 * Request order: events of a clock, then its write, then its read
 * ---------------------------------------------------------------------------- */
static void test_request_order(void)
{
    uint64_t time;
    int64_t k, commit_clock;

    test_name = "request order";
    start(HCE_MODEL_DUPLEX);
    run_to(10);
    CHECK(wr(A_IRQ_EN, (1u << HCE_ST_LATE) | (1u << HCE_ST_COMMIT)) == OKAY, "IRQ_EN");

    /* Refusal flag seen at once, on the line five clocks later */
    CHECK(commit(0, 1) == SLVERR, "late commit");
    k = clk;
    CHECK(rd_bit(A_STATUS, HCE_ST_LATE) == 1, "LATE seen by the next read");
    run_to(k + 5);
    CHECK(hce_model_irq(k + 4) == 0 && hce_model_irq(k + 5) == 1, "irq five clocks after the write");
    CHECK(wr(A_STATUS, 1u << HCE_ST_LATE) == OKAY, "clear");

    /* A commit is pending up to the clock before its commit clock */
    time = next_ctrl_lead() + 40;
    CHECK(commit(time, 0) == OKAY && hce_model_write_decided(), "first commit");
    commit_clock = (int64_t)time / 4;
    run_to(commit_clock - 4);
    CHECK(commit(next_ctrl_lead(), 0) == SLVERR && clk == commit_clock - 1 && hce_model_write_decided(),
          "busy in the clock before the commit clock");
    CHECK(wr(A_STATUS, 0x7FF) == OKAY && clk == commit_clock, "clear at the commit clock");
    CHECK(rd_bit(A_STATUS, HCE_ST_COMMIT) == 0, "the clear takes the COMMIT of its own clock");
    run_to(commit_clock + 5);
    CHECK(hce_model_irq(commit_clock + 3) == 0 && hce_model_irq(commit_clock + 4) == 0,
          "no irq for the commit cleared in its clock");
    run_to(commit_clock + 20);

    /* A commit accepted at the commit clock of the one before is not busy */
    time = next_ctrl_lead() + 40;
    CHECK(commit(time, 0) == OKAY, "second commit");
    commit_clock = (int64_t)time / 4;
    run_to(commit_clock - 3);
    CHECK(commit(next_ctrl_lead(), 0) == OKAY && clk == commit_clock && hce_model_write_decided(),
          "commit accepted at the commit clock of the one before");
    CHECK(rd_bit(A_STATUS, HCE_ST_COMMIT) == 1 && rd_bit(A_STATUS, HCE_ST_BUSY) == 0, "COMMIT, no BUSY");
    CHECK(hce_model_irq(commit_clock + 4) == 1 && hce_model_irq(commit_clock + 3) == 0,
          "event first seen at the commit clock shows four clocks later");
}

/* ----------------------------------------------------------------------------
 * Noise source, straightforward reference
 * ---------------------------------------------------------------------------- */
typedef unsigned __int128 u128;

#define REF_A         UINT64_C(2862933555777941757)
#define REF_C0        UINT64_C(11400714819323198549)
#define REF_C1        UINT64_C(7046029254386353139)
#define REF_A1        107374182u
#define REF_A5        104480u
#define REF_P         2147483647u
#define REF_VALUES    (1 << 20)
#define NOISE_START   499
#define NOISE_LAG     502
#define NOISE_LEAD    20
#define A_NOISE_LEVEL1 (A_NOISE_LEVEL + 0x40)
#define A_NOISE_CTRL1  (A_NOISE_CTRL + 0x40)
#define A_SEED1_0      (A_SEED0 + 0x40)

static const uint32_t spec_seed[2][4] = {
    { 0x243F6A88u, 0x85A308D3u, 0x13198A2Eu, 0x03707344u },
    { 0xA4093822u, 0x299F31D0u, 0x082EFA98u, 0xEC4E6C89u },
};

static uint64_t ref_z[REF_VALUES];

static int64_t floor_div(int64_t a, int64_t b)
{
    int64_t q = a / b;

    if ((a % b != 0) && ((a < 0) != (b < 0)))
        q--;
    return q;
}

/* Z(0) to Z(count - 1) of an output from a 128-bit seed, value by value */
static void ref_sequence(int output, const uint32_t seed[4], uint64_t *z, int count)
{
    u128 s = (u128)seed[3] << 96 | (u128)seed[2] << 64 | (u128)seed[1] << 32 | seed[0];
    uint64_t c = output ? REF_C1 : REF_C0;
    uint64_t x = (uint64_t)(s & ~(uint64_t)0);
    uint64_t y[5];
    int n;

    /* y[j] holds Y(n - 1 - j) */
    y[0] = (uint64_t)(s >> 64 & 0x7FFFFFFF) % REF_P;
    y[1] = (uint64_t)(s >> 96 & 0x7FFFFFFF) % REF_P;
    y[2] = 2 * (uint64_t)(s >> 127 & 1) + (uint64_t)(s >> 95 & 1);
    y[3] = 0;
    y[4] = 1;

    for (n = 0; n < count; n++) {
        uint64_t next;
        x = (uint64_t)(((u128)REF_A * x + c) % ((u128)1 << 64));
        next = (uint64_t)(((u128)REF_A1 * y[0] + (u128)REF_A5 * y[4]) % REF_P);
        y[4] = y[3];
        y[3] = y[2];
        y[2] = y[1];
        y[1] = y[0];
        y[0] = next;
        z[n] = (uint64_t)(((u128)x + ((u128)next << 32)) % ((u128)1 << 64));
    }
}

static int64_t ref_magnitude(uint64_t z)
{
    uint64_t u = z % (UINT64_C(1) << 63);
    uint64_t f, g, t;
    int64_t tt, h, r, y;
    int lead = 0, bit;

    for (bit = 62; bit >= 0 && !(u >> bit & 1); bit--)
        lead++;
    f = (uint64_t)(((u128)u << (lead + 1)) % ((u128)1 << 63));
    g = f >> 60 & 7;
    t = f >> 45 & 0x7FFF;
    tt = 2 * (int64_t)t + 1;
    h = floor_div(hce_noise_table[8 * lead + g][2] * tt, 65536);
    r = hce_noise_table[8 * lead + g][1] + h;
    y = hce_noise_table[8 * lead + g][0] + floor_div(r * tt, 16384);
    return floor_div(y, 16);
}

static int64_t ref_nu(uint64_t z, uint32_t level)
{
    int64_t mantissa = level & 0xFFFF;
    int exponent = (int)(level >> 16 & 0xF);
    int64_t shift = (int64_t)1 << (20 - exponent);
    int64_t v = floor_div(ref_magnitude(z) * mantissa + shift / 2, shift);
    int64_t w = v < 8388607 ? v : 8388607;

    return (z >> 63) ? -w : w;
}

/* DAC code of a noise value with no signal and unity attenuation */
static int32_t ref_code(int64_t nu)
{
    int64_t v = floor_div(nu * 2097152 + 268435456, 536870912);

    return (int32_t)(v > 32767 ? 32767 : v < -32768 ? -32768 : v);
}

static uint64_t mix64(uint64_t x)
{
    x += 0x9E3779B97F4A7C15ull;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
}

/* Inverse upper tail of the unit normal, by Newton steps on log Q */
static long double q_inverse(long double u)
{
    long double x = sqrtl(-2.0L * logl(u));
    int step;

    if (u > 0.3L)
        x = (0.5L - u) * 2.5066282746310002L;
    for (step = 0; step < 60; step++) {
        long double q = 0.5L * erfcl(x / 1.41421356237309504880L);
        long double density = expl(-0.5L * x * x) / 2.50662827463100050242L;
        long double delta = (logl(q) - logl(u)) / (density / q);
        x += delta;
        if (fabsl(delta) < 1e-15L)
            break;
    }
    return x;
}

/* ----------------------------------------------------------------------------
 * Noise source, constants and arithmetic
 * ---------------------------------------------------------------------------- */
static void test_noise_arithmetic(void)
{
    static const uint64_t first_z[2][3] = {
        { 0x1BAA52D5E0B444BDull, 0xC114A1D86DA45B1Eull, 0x45DE8C094FFD28FBull },
        { 0xD70D202579C95D8Dull, 0x61705D2FF8F7E84Cull, 0x8B28315DC5AA570Full },
    };
    static const uint32_t edge_seed[3][4] = {
        { 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu },
        { 0, 0, 0x7FFFFFFFu, 0x80000000u },
        { 0x00000001u, 0, 0x80000000u, 0x7FFFFFFEu },
    };
    struct hce_noise_gen gen;
    uint32_t seed[4];
    int64_t largest = 0, negative = 0;
    long double error = 0.0L;
    int o, n, i, bad;

    test_name = "noise arithmetic";
    CHECK(HCE_NOISE_LCG_MULT == REF_A && HCE_NOISE_LCG_ADD_0 == REF_C0 && HCE_NOISE_LCG_ADD_1 == REF_C1,
          "LCG constants");
    CHECK(HCE_NOISE_MRG_A1 == REF_A1 && HCE_NOISE_MRG_A5 == REF_A5 && HCE_NOISE_MRG_MOD == REF_P,
          "MRG constants");
    CHECK(memcmp(hce_noise_seed_reset, spec_seed, sizeof spec_seed) == 0, "seed reset table");
    CHECK(parse_param("rtl/include/hce_params.vh", "HCE_NOISE_ALIGN") == 21, "noise alignment");

    /* Uniform sequence against the reference and fixed values */
    for (o = 0; o < 2; o++) {
        ref_sequence(o, spec_seed[o], ref_z, 3);
        CHECK(ref_z[0] == first_z[o][0] && ref_z[1] == first_z[o][1] && ref_z[2] == first_z[o][2],
              "reference Z(0) to Z(2) of output %d", o);
    }
    for (i = 0; i < 5; i++) {
        for (o = 0; o < 2; o++) {
            memcpy(seed, i < 2 ? spec_seed[i] : edge_seed[i - 2], sizeof seed);
            ref_sequence(o, seed, ref_z, 200000);
            hce_noise_seed(&gen, o, seed);
            bad = 0;
            for (n = 0; n < 200000; n++)
                if (hce_noise_next(&gen) != ref_z[n])
                    bad++;
            CHECK(bad == 0, "seed set %d output %d: %d values of Z differ", i, o, bad);
        }
    }

    /* All-ones fields give zero, and the MRG state stays nonzero */
    hce_noise_seed(&gen, 0, edge_seed[0]);
    CHECK(gen.mrg[0] == 0 && gen.mrg[1] == 0 && gen.mrg[2] == 3 && gen.mrg[3] == 0 && gen.mrg[4] == 1,
          "state from an all-ones seed");

    /* Transform on values of every leading-zero count */
    bad = 0;
    for (n = 0; n < 2000000; n++) {
        uint64_t z = mix64((uint64_t)n);
        int lead = n % 64;
        z = (z & (UINT64_C(1) << 63)) | (lead == 63 ? 0 : (z & ((UINT64_C(1) << (62 - lead)) - 1))
                                                          | UINT64_C(1) << (62 - lead));
        if ((int64_t)hce_noise_magnitude(z) != ref_magnitude(z))
            bad++;
    }
    CHECK(bad == 0, "%d magnitudes differ from the reference", bad);
    CHECK(hce_noise_magnitude(0) == 600001 && hce_noise_magnitude(UINT64_C(1) << 63) == 600001,
          "U = 0 gives 600,001");
    CHECK(ref_magnitude(0) == 600001, "reference at U = 0");

    /* Every entry and position: y never negative, the largest at U = 0 */
    for (i = 0; i < HCE_NOISE_ENTRIES; i++) {
        int lead = i / 8, segment = i % 8, t;
        for (t = 0; t < 32768; t++) {
            int64_t tt = 2 * t + 1;
            int64_t r = hce_noise_table[i][1] + floor_div(hce_noise_table[i][2] * tt, 65536);
            int64_t y = hce_noise_table[i][0] + floor_div(r * tt, 16384);
            int64_t g = floor_div(y, 16);
            if (y < 0)
                negative++;
            if (g > largest)
                largest = g;
            if (lead <= 44 && t % 61 == 0) {
                long double u = ldexpl(1.0L + (segment + tt / 65536.0L) / 8.0L, -(lead + 2));
                long double d = fabsl((long double)g - 65536.0L * q_inverse(u));
                if (d > error)
                    error = d;
            }
        }
    }
    CHECK(negative == 0, "%lld table positions give a negative y", (long long)negative);
    CHECK(largest == 600001, "largest magnitude %lld", (long long)largest);
    CHECK(error <= 1.2L, "magnitude error %.3Lf against 2^16 Q^-1(u)", error);
    printf("noise: largest magnitude %lld, error %.3Lf\n", (long long)largest, error);

    /* Scaling, zero level and the clamp */
    bad = 0;
    for (n = 0; n < 200000; n++) {
        uint64_t z = mix64((uint64_t)n + 77);
        uint32_t level = (uint32_t)(mix64((uint64_t)n) & 0xFFFFF);
        if (n % 7 == 0)
            level &= 0xF0000;
        if (hce_noise_scale(z, level) != ref_nu(z, level))
            bad++;
        if ((level & 0xFFFF) == 0 && hce_noise_scale(z, level) != 0)
            bad++;
    }
    CHECK(bad == 0, "%d scaled values differ", bad);
    CHECK(hce_noise_scale(UINT64_C(1) << 63, 0xFFFFF) == -8388607, "clamp keeps -2^23 out");
    CHECK(hce_noise_scale(0, 0xFFFFF) == 8388607, "clamp positive");
    CHECK(ref_nu(0x4EFBC8D60B21FBACull, 0xD7FFF) == 8388607
          && hce_noise_scale(0x4EFBC8D60B21FBACull, 0xD7FFF) == 8388607
          && hce_noise_scale(0xCEFBC8D60B21FBACull, 0xD7FFF) == -8388607, "v = 2^23 is clamped");
    CHECK(hce_noise_scale(0, 0x02000) == 4688 && hce_noise_scale(0, 0xD0001) == 4688,
          "level 2.0 at U = 0 is 9.16 sigma");
    CHECK(hce_noise_scale(0, 0x00000) == 0 && hce_noise_scale(0, 0xF0000) == 0, "level zero");
}

/* ----------------------------------------------------------------------------
 * Noise source at the DAC
 * ---------------------------------------------------------------------------- */

/* Codes of output clocks first to last against a sequence started at m0 */
static int noise_codes_off(int output, int64_t first, int64_t last, const uint64_t *z, int64_t m0,
                           uint32_t level)
{
    int64_t m;
    int k, bad = 0;

    for (m = first; m <= last; m++)
        for (k = 0; k < 4; k++) {
            int64_t n = 8 * (m - m0) + 2 * k;
            int32_t want_i = m < m0 ? 0 : ref_code(ref_nu(z[n], level));
            int32_t want_q = m < m0 ? 0 : ref_code(ref_nu(z[n + 1], level));
            if (cap_i[output][4 * m + k] != want_i || cap_q[output][4 * m + k] != want_q)
                bad++;
        }
    return bad;
}

static int noise_zero_off(int output, int64_t first, int64_t last)
{
    int64_t s;
    int bad = 0;

    for (s = 4 * first; s < 4 * (last + 1); s++)
        if (cap_i[output][s] != 0 || cap_q[output][s] != 0)
            bad++;
    return bad;
}

static void test_noise_start(void)
{
    static uint64_t other[REF_VALUES];
    const uint32_t level = 0x64B00;
    int64_t last = CAPTURE / 4 - 1, k, s;
    int nonzero = 0;

    test_name = "noise from reset";
    ref_sequence(0, spec_seed[0], ref_z, REF_VALUES);
    ref_sequence(1, spec_seed[1], other, REF_VALUES);
    start(HCE_MODEL_DUPLEX);
    CHECK(wr(A_NOISE_LEVEL, level) == OKAY, "level 300.0 on output 0");
    run_to(last + HCE_LATENCY + 2);

    CHECK(noise_zero_off(0, 0, NOISE_START - 1) == 0, "nu = 0 before output clock 499");
    CHECK(noise_codes_off(0, NOISE_START - 1, last, ref_z, NOISE_START, level) == 0,
          "output 0 follows the reset seed from output clock 499");
    CHECK(noise_zero_off(1, 0, last) == 0, "level 0 gives nu = 0 on output 1");
    for (s = 4 * NOISE_START; s < 4 * NOISE_START + 64; s++)
        nonzero += cap_i[0][s] != 0;
    CHECK(nonzero > 48, "noise present from output clock 499 (%d of 64)", nonzero);
    CHECK(dac_errors == 0, "every DAC call answered");

    /* Output 1 from its own reset seed, started late at a level */
    start(HCE_MODEL_DUPLEX);
    run_to(3000);
    CHECK(wr(A_NOISE_LEVEL1, 0x03000) == OKAY, "level 3.0 on output 1");
    k = clk;
    run_to(last + HCE_LATENCY + 2);
    CHECK(noise_codes_off(1, k - NOISE_LEAD, last, other, NOISE_START, 0x03000) == 0,
          "output 1 continues its reset sequence");
    CHECK(noise_zero_off(1, 0, k - NOISE_LEAD - 1) == 0, "output 1 silent before its level");
    CHECK(noise_zero_off(1, k - NOISE_LEAD, k - NOISE_LEAD + 100) != 0, "output 1 noise present");
}

static void test_noise_level_change(void)
{
    const uint32_t first_level = 0x64B00, second_level = 0xC1770;
    int64_t k, last = 20000;

    test_name = "noise level change";
    ref_sequence(0, spec_seed[0], ref_z, REF_VALUES);
    start(HCE_MODEL_DUPLEX);
    CHECK(wr(A_NOISE_LEVEL, first_level) == OKAY, "first level");
    run_to(5000);
    CHECK(wr(A_NOISE_LEVEL, second_level) == OKAY, "second level");
    k = clk;
    run_to(last + HCE_LATENCY + 2);
    CHECK(noise_codes_off(0, NOISE_START, k - NOISE_LEAD - 1, ref_z, NOISE_START, first_level) == 0,
          "first level up to output clock k - 28");
    CHECK(noise_codes_off(0, k - NOISE_LEAD, last, ref_z, NOISE_START, second_level) == 0,
          "second level from output clock k - 20");
    CHECK(noise_codes_off(0, k - NOISE_LEAD, k - NOISE_LEAD, ref_z, NOISE_START, first_level) != 0,
          "the level change is visible at output clock k - 20");

    /* A refused level changes nothing */
    CHECK(wr(A_NOISE_LEVEL, 0x2FFF) == SLVERR && rd_bit(A_STATUS, HCE_ST_PROG_ERR) == 1, "level below 3.0");
    run_to(last + 2000 + HCE_LATENCY + 2);
    CHECK(noise_codes_off(0, last, last + 2000, ref_z, NOISE_START, second_level) == 0,
          "refused level leaves the noise");
}

static void test_noise_reseed(void)
{
    static uint64_t fresh[REF_VALUES], third[REF_VALUES];
    const uint32_t level = 0x04000;
    const uint32_t new_seed[4] = { 0x01234567u, 0x89ABCDEFu, 0xFEDCBA98u, 0x76543210u };
    const uint32_t late_seed[4] = { 0x0BADF00Du, 0x00C0FFEEu, 0xFFFFFFFFu, 0x80000001u };
    uint32_t data, mask;
    int64_t k1, k2, k3, last;
    int w;

    test_name = "noise reseed";
    ref_sequence(1, spec_seed[1], ref_z, REF_VALUES);
    ref_sequence(1, new_seed, fresh, REF_VALUES);
    ref_sequence(1, late_seed, third, REF_VALUES);
    start(HCE_MODEL_DUPLEX);
    for (w = 0; w < 4; w++) {
        int resp = rd(A_SEED1_0 + 4 * w, &data, &mask);
        CHECK(resp == OKAY && data == spec_seed[1][w] && mask == 0xFFFFFFFFu,
              "output 1 SEED%d reset value %08x", w, data);
    }
    CHECK(wr(A_NOISE_LEVEL1, level) == OKAY, "level 4.0");

    /* Seeds alone change nothing; a later seed write misses the reseed */
    run_to(1000);
    for (w = 0; w < 4; w++)
        wr(A_SEED1_0 + 4 * w, new_seed[w]);
    run_to(2000);
    CHECK(wr(A_NOISE_CTRL1, 1) == OKAY, "reseed");
    k1 = clk;
    CHECK(wr(A_SEED1_0, 0xDEADBEEFu) == OKAY && rd_value(A_SEED1_0) == 0xDEADBEEFu, "seed after reseed");
    last = k1 + NOISE_LAG + 4000;
    run_to(last + HCE_LATENCY + 2);
    CHECK(noise_codes_off(1, NOISE_START, k1 + NOISE_LAG - 1, ref_z, NOISE_START, level) == 0,
          "old sequence up to output clock k + 494");
    CHECK(noise_codes_off(1, k1 + NOISE_LAG, last, fresh, k1 + NOISE_LAG, level) == 0,
          "new sequence from output clock k + 502");
    CHECK(noise_zero_off(0, 0, last) == 0, "output 0 untouched");

    /* A second reseed within 513 clocks cancels the first */
    for (w = 0; w < 4; w++)
        wr(A_SEED1_0 + 4 * w, new_seed[w]);
    run_to(last + 1000);
    CHECK(wr(A_NOISE_CTRL1, 1) == OKAY, "reseed to cancel");
    k2 = clk;
    for (w = 0; w < 4; w++)
        wr(A_SEED1_0 + 4 * w, late_seed[w]);
    run_to(k2 + 513 - 1);
    CHECK(wr(A_NOISE_CTRL1, 1) == OKAY && clk == k2 + 513, "reseed at k + 513");
    k3 = clk;
    last = k3 + NOISE_LAG + 3000;
    run_to(last + HCE_LATENCY + 2);
    CHECK(noise_codes_off(1, k1 + NOISE_LAG, k3 + NOISE_LAG - 1, fresh, k1 + NOISE_LAG, level) == 0,
          "cancelled reseed: the running sequence goes on");
    CHECK(noise_codes_off(1, k3 + NOISE_LAG, last, third, k3 + NOISE_LAG, level) == 0,
          "later reseed takes effect");

    /* 514 clocks apart both take effect */
    for (w = 0; w < 4; w++)
        wr(A_SEED1_0 + 4 * w, new_seed[w]);
    CHECK(wr(A_NOISE_CTRL1, 1) == OKAY, "reseed, first of two");
    k1 = clk;
    for (w = 0; w < 4; w++)
        wr(A_SEED1_0 + 4 * w, late_seed[w]);
    run_to(k1 + 514 - 1);
    CHECK(wr(A_NOISE_CTRL1, 1) == OKAY && clk == k1 + 514, "reseed at k + 514");
    k2 = clk;
    last = k2 + NOISE_LAG + 1000;
    run_to(last + HCE_LATENCY + 2);
    CHECK(noise_codes_off(1, k3 + NOISE_LAG, k1 + NOISE_LAG - 1, third, k3 + NOISE_LAG, level) == 0,
          "sequence before the first of two");
    CHECK(noise_codes_off(1, k1 + NOISE_LAG, k2 + NOISE_LAG - 1, fresh, k1 + NOISE_LAG, level) == 0,
          "first of two runs for 514 clocks");
    CHECK(noise_codes_off(1, k2 + NOISE_LAG, last, third, k2 + NOISE_LAG, level) == 0,
          "second of two");
    CHECK(dac_errors == 0, "every DAC call answered");
}

/* Reset counts as a reseed at clock -3, so a reseed up to clock 510 cancels it */
static void test_noise_reset_cancel(void)
{
    const uint32_t level = 0x04000;
    int64_t k, last;

    test_name = "noise reset cancel";
    ref_sequence(0, spec_seed[0], ref_z, REF_VALUES);
    start(HCE_MODEL_DUPLEX);
    CHECK(wr(A_NOISE_LEVEL, level) == OKAY, "level");
    run_to(509);
    CHECK(wr(A_NOISE_CTRL, 1) == OKAY && clk == 510, "reseed at clock 510");
    k = clk;
    last = k + NOISE_LAG + 500;
    run_to(last + HCE_LATENCY + 2);
    CHECK(noise_zero_off(0, 0, k + NOISE_LAG - 1) == 0, "reset start cancelled");
    CHECK(noise_codes_off(0, k + NOISE_LAG, last, ref_z, k + NOISE_LAG, level) == 0,
          "reset seed from output clock 1005");

    start(HCE_MODEL_DUPLEX);
    CHECK(wr(A_NOISE_LEVEL, level) == OKAY, "level");
    run_to(510);
    CHECK(wr(A_NOISE_CTRL, 1) == OKAY && clk == 511, "reseed at clock 511");
    k = clk;
    last = k + NOISE_LAG + 500;
    run_to(last + HCE_LATENCY + 2);
    CHECK(noise_codes_off(0, 0, k + NOISE_LAG - 1, ref_z, NOISE_START, level) == 0,
          "reset start kept");
    CHECK(noise_codes_off(0, k + NOISE_LAG, last, ref_z, k + NOISE_LAG, level) == 0,
          "restart from the reset seed");
}

/* Noise adds to the signal before the rounding to the code */
static void test_noise_with_signal(void)
{
    static int32_t plain_i[CAPTURE];
    struct rec r;
    uint64_t time;
    int64_t s, m;
    int bad = 0, exact = 0, count = 0;

    test_name = "noise with signal";
    ref_sequence(0, spec_seed[0], ref_z, REF_VALUES);
    for (int pass = 0; pass < 2; pass++) {
        start(HCE_MODEL_DUPLEX);
        if (pass)
            CHECK(wr(A_NOISE_LEVEL, 0x80C80) == OKAY, "level 200.0");
        run_to(10);
        r = tap_record(LD_ALL | ENABLE, 5 * ONE_SAMPLE + (ONE_SAMPLE >> 3), 0, 0x2345);
        stage(0, &r);
        time = next_ctrl_lead();
        CHECK(commit(time, 1) == OKAY, "commit");
        run_out(40000);
        if (!pass)
            memcpy(plain_i, cap_i[0], sizeof plain_i);
    }
    for (s = 4 * NOISE_START; s < 40000; s++) {
        int32_t noise;
        m = s / 4;
        noise = (int32_t)ref_nu(ref_z[8 * (m - NOISE_START) + 2 * (s % 4)], 0x80C80);
        if (abs(cap_i[0][s] - plain_i[s] - ref_code(noise)) > 1)
            bad++;
        exact += cap_i[0][s] - plain_i[s] == ref_code(noise);
        count++;
    }
    CHECK(bad == 0, "%d samples off by more than one code", bad);
    CHECK(exact > count / 2 && exact < count, "noise added before rounding (%d of %d exact)", exact, count);
}

static void test_noise_speed(void)
{
    clock_t begin;
    double seconds;

    test_name = "noise speed";
    start(HCE_MODEL_DUPLEX);
    wr(A_NOISE_LEVEL, 0x64B00);
    wr(A_NOISE_LEVEL1, 0x64B00);
    begin = clock();
    run_to(NOISE_START + (1 << 17) + HCE_LATENCY + 2);
    seconds = (double)(clock() - begin) / CLOCKS_PER_SEC;
    printf("noise: 2^20 samples of both outputs in %.2f s\n", seconds);
    CHECK(seconds < 20.0, "2^20 samples take %.1f s", seconds);
}

/* ----------------------------------------------------------------------------
 * Long run through the rings
 * ---------------------------------------------------------------------------- */
static void test_long_run(void)
{
    struct rec r;
    uint64_t time;
    int64_t s;
    int bad = 0;

    test_name = "long run";
    start(HCE_MODEL_DUPLEX);
    run_to(10);
    r = tap_record(LD_ALL | ENABLE, 8191 * ONE_SAMPLE, 0, UNITY);
    stage(0, &r);
    time = next_ctrl_lead();
    CHECK(commit(time, 1) == OKAY, "longest delay");
    run_out(60000);
    for (s = (int64_t)time; s < 60000; s++)
        if (!near16(cap_i[0][s], x_sample(0, s - 8191, 0)))
            bad++;
    CHECK(bad == 0, "%d samples off at delay 8191", bad);
    CHECK(dac_errors == 0, "every DAC call answered");
}

int main(void)
{
    test_constants();
    test_tables();
    test_flag_rules();
    test_registers();
    test_integer_delay();
    test_fraction();
    test_disabled();
    test_commit_rules();
    test_saturation();
    test_saturation_negative();
    test_saturation_edge();
    test_gain_ramp();
    test_gain_wrap();
    test_rotation();
    test_clamp();
    test_continuity();
    test_settings();
    test_trigger_irq();
    test_irq_commit_cleared();
    test_irq_sat_cleared();
    test_irq_late_cleared();
    test_array();
    test_playback_interim();
    test_playback();
    test_playback_late();
    test_playback_stop_late();
    test_playback_banks();
    test_request_order();
    test_long_run();
    test_noise_arithmetic();
    test_noise_start();
    test_noise_level_change();
    test_noise_reseed();
    test_noise_reset_cancel();
    test_noise_with_signal();
    test_noise_speed();

    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
