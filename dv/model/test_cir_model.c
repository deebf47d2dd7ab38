/* ============================================================================
 * test_cir_model.c  Self-test of the CIR model against hand cases
 * ============================================================================ */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "hce_cir_model.h"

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
 * Register addresses
 * ---------------------------------------------------------------------------- */
#define A_ID          0x0000
#define A_LEADS       0x0004
#define A_DONE_FIXED  0x0008
#define A_CTRL        0x0010
#define A_STATE       0x0014
#define A_STATUS      0x0020
#define A_IRQ_EN      0x0024
#define A_COUNT_LO    0x0030
#define A_COUNT_HI    0x0034
#define A_TRIG_LO     0x0038
#define A_TRIG_HI     0x003C
#define A_CODE_LEN    0x0040
#define A_SPACING     0x0044
#define A_SYMBOLS     0x0048
#define A_NOISE_WIN   0x004C
#define A_SEARCH      0x0050
#define A_THRESH      0x0054
#define A_START_LO    0x0058
#define A_START_HI    0x005C
#define A_CODE0       0x0060
#define A_CODE7       0x007C
#define A_RESULT      0x0080
#define A_SCALE       0x0084
#define A_T0_LO       0x0088
#define A_PEAK_INDEX  0x0090
#define A_PEAK_LO     0x0094
#define A_NOISE_LO    0x009C
#define A_THRESH_LO   0x00A4
#define A_EDGE_INDEX  0x00AC
#define A_EDGE_POWER  0x00B0
#define A_BEFORE_LO   0x00B8
#define A_EDGE_FRAC   0x00C0
#define A_TS_FRAC     0x00C4
#define A_TS_LO       0x00C8
#define A_WINDOW      0x4000

#define CTRL_NOW      1u
#define CTRL_TIME     2u
#define CTRL_TRIGGER  3u
#define CTRL_ABORT    0x10u

#define ST_DONE       0x01u
#define ST_BUSY       0x02u
#define ST_CONFIG     0x04u
#define ST_LATE       0x08u
#define ST_TRIG       0x10u

#define OKAY          HCE_CIR_MODEL_OKAY
#define SLVERR        HCE_CIR_MODEL_SLVERR

/* ----------------------------------------------------------------------------
 * Stimulus and requests
 * ---------------------------------------------------------------------------- */
#define STIM_SAMPLES  262144

static uint64_t  stim_base;
static int16_t   stim_i[STIM_SAMPLES];
static int16_t   stim_q[STIM_SAMPLES];
static long long fed;

static void stim_put(uint64_t n, int i, int q)
{
    if (n < stim_base || n - stim_base >= STIM_SAMPLES) {
        printf("stimulus sample %llu outside the table\n", (unsigned long long)n);
        exit(2);
    }
    stim_i[n - stim_base] = (int16_t)i;
    stim_q[n - stim_base] = (int16_t)q;
}

static void sample_at(uint64_t n, int *i, int *q)
{
    *i = *q = 0;
    if (n >= stim_base && n - stim_base < STIM_SAMPLES) {
        *i = stim_i[n - stim_base];
        *q = stim_q[n - stim_base];
    }
}

static void feed_to(long long m)
{
    int i[4], q[4], lane;

    for (; fed <= m; fed++) {
        for (lane = 0; lane < 4; lane++)
            sample_at(4 * (uint64_t)fed + lane, &i[lane], &q[lane]);
        hce_cir_model_adc(fed, i[0], i[1], i[2], i[3], q[0], q[1], q[2], q[3]);
    }
}

/* Leaves out the words of idle clocks, which the model never uses */
static void skip_to(long long m)
{
    if (m > fed)
        fed = m;
}

static void begin(const char *name, uint64_t base)
{
    test_name = name;
    hce_cir_model_reset();
    memset(stim_i, 0, sizeof stim_i);
    memset(stim_q, 0, sizeof stim_q);
    stim_base = base;
    fed = 0;
}

static int wr_strobe(long long k, int addr, uint32_t data, int strb)
{
    feed_to(k);
    return hce_cir_model_write(k, addr, (int)data, strb);
}

static int wr(long long k, int addr, uint32_t data)
{
    return wr_strobe(k, addr, data, 0xF);
}

static uint32_t rd(long long k, int addr, int *resp)
{
    int data;

    feed_to(k);
    *resp = hce_cir_model_read(k, addr, &data);
    return (uint32_t)data;
}

static int irq_at(long long x)
{
    feed_to(x);
    return hce_cir_model_irq(x);
}

static void expect_write(long long k, int addr, uint32_t data, int resp, int line)
{
    int got = wr(k, addr, data);

    check(got == resp, line, "write 0x%04x data 0x%08x at %lld: resp %d, expected %d",
          addr, data, k, got, resp);
}

#define WRITE_OK(k, addr, data)  expect_write((k), (addr), (data), OKAY, __LINE__)
#define WRITE_ERR(k, addr, data) expect_write((k), (addr), (data), SLVERR, __LINE__)

static void expect_read(long long k, int addr, int resp, uint32_t value, int line)
{
    int got_resp;
    uint32_t got = rd(k, addr, &got_resp);

    check(got_resp == resp && got == value, line,
          "read 0x%04x at %lld: resp %d data 0x%08x, expected resp %d data 0x%08x",
          addr, k, got_resp, got, resp, value);
}

#define EXPECT(k, addr, value)   expect_read((k), (addr), OKAY, (value), __LINE__)
#define EXPECT_ERR(k, addr)      expect_read((k), (addr), SLVERR, 0, __LINE__)

static void expect_run(long long t0, long long m_last, long long d, int line)
{
    long long got_t0, got_m_last, got_d;
    int active = hce_cir_model_run(&got_t0, &got_m_last, &got_d);

    check(active == 1 && got_t0 == t0 && got_m_last == m_last && got_d == d, line,
          "run %d t0 %lld m_last %lld d %lld, expected t0 %lld m_last %lld d %lld",
          active, got_t0, got_m_last, got_d, t0, m_last, d);
}

#define EXPECT_RUN(t0, m_last, d) expect_run((t0), (m_last), (d), __LINE__)

static void expect_no_run(int line)
{
    long long t0, m_last, d;
    int active = hce_cir_model_run(&t0, &m_last, &d);

    check(active == 0 && t0 == -1 && m_last == -1 && d == -1, line,
          "run %d t0 %lld, expected none", active, t0);
}

#define EXPECT_NO_RUN() expect_no_run(__LINE__)

static void expect_waiting(int line)
{
    long long t0, m_last, d;
    int active = hce_cir_model_run(&t0, &m_last, &d);

    check(active == 1 && t0 == -1 && m_last == -1 && d == -1, line,
          "run %d t0 %lld, expected a start waiting for its trigger", active, t0);
}

#define EXPECT_WAITING() expect_waiting(__LINE__)

/* ----------------------------------------------------------------------------
 * Run setup and results
 * ---------------------------------------------------------------------------- */
struct setup {
    uint32_t k, s, n, ns, nl, w, nf, pf;
    uint32_t code[8];
};

static const struct setup single_plus = { 1, 16, 1, 0, 0, 1, 768, 64, { 0x1 } };

/* Fourteen writes, one a clock from clock k; returns the next free clock */
static long long configure(long long k, const struct setup *setup)
{
    int i;

    WRITE_OK(k++, A_CODE_LEN, setup->k);
    WRITE_OK(k++, A_SPACING, setup->s);
    WRITE_OK(k++, A_SYMBOLS, setup->n);
    WRITE_OK(k++, A_NOISE_WIN, setup->ns | setup->nl << 16);
    WRITE_OK(k++, A_SEARCH, setup->w);
    WRITE_OK(k++, A_THRESH, setup->nf | setup->pf << 16);
    for (i = 0; i < 8; i++)
        WRITE_OK(k++, A_CODE0 + 4 * i, setup->code[i]);
    return k;
}

struct expect {
    uint32_t result;
    uint32_t scale;
    uint64_t t0;
    uint32_t peak_index;
    uint64_t peak;
    uint64_t noise;
    uint64_t threshold;
    uint32_t edge_index;
    uint64_t edge_power;
    uint64_t before;
    uint32_t frac;
    uint64_t ts_int;
    uint32_t ts_frac;
};

/* Twenty reads, one a clock from clock k; returns the next free clock */
static long long expect_results(long long k, const struct expect *e, int line)
{
    static const char *const names[20] = {
        "RESULT", "SCALE", "T0_LO", "T0_HI", "PEAK_INDEX", "PEAK_LO", "PEAK_HI",
        "NOISE_LO", "NOISE_HI", "THRESH_LO", "THRESH_HI", "EDGE_INDEX",
        "EDGE_POWER_LO", "EDGE_POWER_HI", "BEFORE_LO", "BEFORE_HI", "EDGE_FRAC",
        "TS_FRAC", "TS_LO", "TS_HI",
    };
    uint32_t want[20] = {
        e->result, e->scale, (uint32_t)e->t0, (uint32_t)(e->t0 >> 32), e->peak_index,
        (uint32_t)e->peak, (uint32_t)(e->peak >> 32),
        (uint32_t)e->noise, (uint32_t)(e->noise >> 32),
        (uint32_t)e->threshold, (uint32_t)(e->threshold >> 32), e->edge_index,
        (uint32_t)e->edge_power, (uint32_t)(e->edge_power >> 32),
        (uint32_t)e->before, (uint32_t)(e->before >> 32), e->frac,
        e->ts_frac, (uint32_t)e->ts_int, (uint32_t)(e->ts_int >> 32),
    };
    int i, resp;

    for (i = 0; i < 20; i++) {
        uint32_t got = rd(k, A_RESULT + 4 * i, &resp);
        check(resp == OKAY && got == want[i], line, "%s at %lld: resp %d 0x%08x, expected 0x%08x",
              names[i], k, resp, got, want[i]);
        k++;
    }
    return k;
}

#define EXPECT_RESULTS(k, e) expect_results((k), (e), __LINE__)

static void expect_cir(long long k, int tau, int32_t hi, int32_t hq, int line)
{
    expect_read(k, A_WINDOW + 8 * tau, OKAY, (uint32_t)hi, line);
    expect_read(k + 1, A_WINDOW + 8 * tau + 4, OKAY, (uint32_t)hq, line);
}

#define EXPECT_CIR(k, tau, hi, hq) expect_cir((k), (tau), (hi), (hq), __LINE__)

/* ----------------------------------------------------------------------------
 * Register map
 * ---------------------------------------------------------------------------- */

static void test_reset_values(void)
{
    long long k = 0;

    begin("reset values", 0);
    EXPECT(k++, A_ID, 0x48434952u);
    EXPECT(k++, A_LEADS, 0x0808u);
    EXPECT(k++, A_DONE_FIXED, 200u);
    EXPECT(k++, A_CTRL, 0u);
    EXPECT(k++, A_STATE, 0u);
    EXPECT(k++, A_STATUS, 0u);
    EXPECT(k++, A_IRQ_EN, 0u);
    EXPECT(k++, A_COUNT_HI, 0u);
    EXPECT(k++, A_TRIG_LO, 0u);
    EXPECT(k++, A_TRIG_HI, 0u);
    EXPECT(k++, A_CODE_LEN, 1u);
    EXPECT(k++, A_SPACING, 16u);
    EXPECT(k++, A_SYMBOLS, 1u);
    EXPECT(k++, A_NOISE_WIN, 0u);
    EXPECT(k++, A_SEARCH, 1u);
    EXPECT(k++, A_THRESH, 0x00400300u);
    EXPECT(k++, A_START_LO, 0u);
    EXPECT(k++, A_START_HI, 0u);
    for (int i = 0; i < 8; i++)
        EXPECT(k++, A_CODE0 + 4 * i, 0u);
    for (int a = A_RESULT; a <= 0x00CC; a += 4)
        EXPECT(k++, a, 0u);
    EXPECT_ERR(k++, A_WINDOW);
    EXPECT_ERR(k++, A_WINDOW + 4);
    EXPECT_NO_RUN();
    CHECK(irq_at(k) == 0, "irq after reset");
}

static void test_access_types(void)
{
    static const int unmapped[] = { 0x000C, 0x0018, 0x001C, 0x0028, 0x002C, 0x00D0, 0x0100, 0x3FFC };
    static const int read_only[] = { A_ID, A_LEADS, A_DONE_FIXED, A_STATE, A_COUNT_LO, A_COUNT_HI,
                                     A_TRIG_LO, A_TRIG_HI, A_RESULT, A_SCALE, A_PEAK_LO, 0x00CC };
    long long k = 0;
    unsigned i;

    begin("access types", 0);

    /* Reserved fields */
    WRITE_OK(k++, A_CODE_LEN, 0xFFFFFFFFu);
    WRITE_OK(k++, A_SPACING, 0xFFFFFFFFu);
    WRITE_OK(k++, A_SYMBOLS, 0xFFFFFFFFu);
    WRITE_OK(k++, A_NOISE_WIN, 0xFFFFFFFFu);
    WRITE_OK(k++, A_SEARCH, 0xFFFFFFFFu);
    WRITE_OK(k++, A_THRESH, 0xFFFFFFFFu);
    WRITE_OK(k++, A_START_LO, 0xFFFFFFFFu);
    WRITE_OK(k++, A_START_HI, 0xFFFFFFFFu);
    WRITE_OK(k++, A_CODE0, 0xFFFFFFFFu);
    WRITE_OK(k++, A_CODE7, 0xFFFFFFFFu);
    WRITE_OK(k++, A_IRQ_EN, 0xFFFFFFFFu);
    EXPECT(k++, A_CODE_LEN, 0x7Fu);
    EXPECT(k++, A_SPACING, 0x1Fu);
    EXPECT(k++, A_SYMBOLS, 0x1FFFu);
    EXPECT(k++, A_NOISE_WIN, 0x000F07FFu);
    EXPECT(k++, A_SEARCH, 0x3FFu);
    EXPECT(k++, A_THRESH, 0x00FFFFFFu);
    EXPECT(k++, A_START_LO, 0xFFFFFFFFu);
    EXPECT(k++, A_START_HI, 0xFFFFFFFFu);
    EXPECT(k++, A_CODE0, 0xFFFFFFFFu);
    EXPECT(k++, A_CODE7, 0x3FFFFFFFu);
    EXPECT(k++, A_IRQ_EN, 0x1Fu);

    /* Address bits [1:0] ignored */
    EXPECT(k++, A_ID + 3, 0x48434952u);
    WRITE_OK(k++, A_SEARCH + 2, 5u);
    EXPECT(k++, A_SEARCH + 1, 5u);

    /* Read-only registers refuse writes and keep their value */
    for (i = 0; i < sizeof read_only / sizeof read_only[0]; i++)
        WRITE_ERR(k++, read_only[i], 0x12345678u);
    EXPECT(k++, A_ID, 0x48434952u);
    EXPECT(k++, A_STATE, 0u);
    EXPECT(k++, A_RESULT, 0u);

    /* Unmapped addresses */
    for (i = 0; i < sizeof unmapped / sizeof unmapped[0]; i++) {
        EXPECT_ERR(k++, unmapped[i]);
        WRITE_ERR(k++, unmapped[i], 0xFFFFFFFFu);
    }

    /* The CIR window refuses writes */
    WRITE_ERR(k++, A_WINDOW, 1u);
    WRITE_ERR(k++, 0x7FFC, 1u);

    /* Partial strobes change nothing and set no flag */
    CHECK(wr_strobe(k++, A_SEARCH, 7u, 0x7) == SLVERR, "partial strobe accepted");
    CHECK(wr_strobe(k++, A_SEARCH, 7u, 0x0) == SLVERR, "empty strobe accepted");
    EXPECT(k++, A_SEARCH, 5u);
    WRITE_OK(k++, A_CODE_LEN, 1u);
    WRITE_OK(k++, A_SPACING, 16u);
    WRITE_OK(k++, A_SYMBOLS, 1u);
    WRITE_OK(k++, A_NOISE_WIN, 0u);
    WRITE_OK(k++, A_SEARCH, 1u);
    CHECK(wr_strobe(k++, A_CTRL, CTRL_NOW, 0xE) == SLVERR, "partial strobe start accepted");
    CHECK(wr_strobe(k++, A_CTRL, CTRL_ABORT, 0x1) == SLVERR, "partial strobe abort accepted");
    CHECK(wr_strobe(k++, 0x000C, 0u, 0x3) == SLVERR, "partial strobe unmapped accepted");
    EXPECT(k++, A_STATE, 0u);
    EXPECT(k++, A_STATUS, 0u);
    EXPECT_NO_RUN();

    /* Start refused as CONFIG sets the flag, a partial strobe clear leaves it */
    WRITE_ERR(k++, A_CTRL, CTRL_TIME);
    EXPECT(k++, A_STATUS, ST_CONFIG);
    CHECK(wr_strobe(k++, A_STATUS, ST_CONFIG, 0xE) == SLVERR, "partial strobe clear accepted");
    EXPECT(k++, A_STATUS, ST_CONFIG);
    WRITE_OK(k++, A_STATUS, ST_CONFIG);
    EXPECT(k++, A_STATUS, 0u);

    /* CTRL with nothing to do */
    WRITE_OK(k++, A_CTRL, 0u);
    WRITE_OK(k++, A_CTRL, 0xFFFFFFECu);
    EXPECT(k++, A_STATE, 0u);
    EXPECT(k++, A_STATUS, 0u);
}

static void test_count_and_trigger(void)
{
    long long big = 0x40000001LL, t = 0x40000015LL;

    begin("count and trigger time", 0);
    EXPECT(0, A_COUNT_HI, 0u);
    EXPECT(5, A_COUNT_LO, 20u);
    EXPECT(6, A_COUNT_HI, 0u);

    /* 4 * 0x40000001 = 0x1_0000_0004 */
    skip_to(big);
    EXPECT(big, A_COUNT_LO, 4u);
    EXPECT(big + 1, A_COUNT_HI, 1u);
    EXPECT(big + 2, A_COUNT_LO, 12u);
    EXPECT(big + 3, A_COUNT_LO, 16u);
    EXPECT(big + 10, A_COUNT_HI, 1u);

    /* Capture of trigger time 4t = 0x1_0000_0054 is an event of clock t + 1 */
    hce_cir_model_trigger(t);
    EXPECT(t, A_TRIG_LO, 0u);
    EXPECT(t + 1, A_TRIG_LO, 0x54u);
    EXPECT(t + 2, A_TRIG_HI, 1u);
    EXPECT(t + 3, A_STATUS, ST_TRIG);
    WRITE_OK(t + 3, A_STATUS, ST_TRIG);
    EXPECT(t + 4, A_STATUS, 0u);
    EXPECT(t + 5, A_TRIG_LO, 0x54u);
}

/* ----------------------------------------------------------------------------
 * Results
 * ---------------------------------------------------------------------------- */

/* K = 1 and c(0) = +1, so h = A. Start now at 20: t0 = 112, m0 = 28,
 * m_last = 43, DETECT at 43 + 154 = 197, T_DONE = 48 - 17 + 1 + 200 = 232,
 * DONE at 275. */
static void test_single_impulse(void)
{
    struct expect e = {
        .result = 1, .t0 = 112, .peak_index = 10, .peak = 1250000, .noise = 0,
        .threshold = 312500, .edge_index = 10, .edge_power = 1250000, .before = 0,
        .frac = 49152, .ts_int = 121, .ts_frac = 16384,
    };
    long long k;

    begin("K = 1 impulse", 0);
    stim_put(122, 1000, -500);
    stim_put(111, 2000, 2000);
    stim_put(176, 2000, 2000);

    k = configure(0, &single_plus);
    WRITE_OK(k, A_IRQ_EN, ST_DONE);
    WRITE_OK(20, A_CTRL, CTRL_NOW);
    EXPECT_RUN(112, 43, 275);

    EXPECT(20, A_STATE, 1u);
    EXPECT(27, A_STATE, 1u);
    EXPECT(28, A_STATE, 2u);
    EXPECT(43, A_STATE, 2u);
    EXPECT(44, A_STATE, 3u);
    EXPECT(196, A_STATE, 3u);
    EXPECT(197, A_STATE, 4u);
    EXPECT_ERR(272, A_WINDOW + 80);
    EXPECT(273, A_RESULT, 0u);
    EXPECT(274, A_STATE, 4u);
    CHECK(irq_at(274) == 0, "irq before DONE");
    CHECK(irq_at(275) == 1, "irq at DONE");
    CHECK(irq_at(274) == 0, "irq history before DONE");
    EXPECT(275, A_STATE, 0x105u);
    EXPECT(276, A_STATUS, ST_DONE);

    k = EXPECT_RESULTS(277, &e);
    EXPECT_CIR(k, 10, 1000, -500);
    EXPECT_CIR(k + 2, 11, 0, 0);
    EXPECT_CIR(k + 4, 9, 0, 0);
    EXPECT_CIR(k + 6, 0, 0, 0);
    EXPECT_CIR(k + 8, 63, 0, 0);
    EXPECT_CIR(k + 10, 64, 0, 0);
    EXPECT_CIR(k + 12, 2047, 0, 0);
    WRITE_ERR(k + 14, A_WINDOW + 80, 0u);
    EXPECT_CIR(k + 15, 10, 1000, -500);

    /* The clear takes the flag down and the interrupt with it */
    WRITE_OK(k + 20, A_STATUS, ST_DONE);
    EXPECT(k + 20, A_STATUS, 0u);
    CHECK(irq_at(k + 20) == 0, "irq after clear");
    CHECK(irq_at(k + 19) == 1, "irq history before clear");
    EXPECT(k + 21, A_STATE, 0x105u);
}

/* K = 7, S = 4, D = 16, P = 112, code + + - 0 + - + with entry 3 written as
 * 2'b10 and junk in the unused entries. An impulse of 100 at n = 0 gives
 * h((0 - 16 i) mod 112) = 100 c(i): +100 at 0, 96, 48, 16 and -100 at 80,
 * 32. The noise window 100 .. 115 wraps and holds tap 0, so q = 625 and
 * T = max(1875, 2500). The search window 102 .. 111, 0 wraps and finds 0,
 * whose edge position wraps to 111 + 0.25. */
static void test_code_impulse(void)
{
    static const struct setup setup = {
        7, 4, 1, 100, 4, 10, 768, 64, { 0x55555DB5u, 0xFFFFFFFFu },
    };
    struct expect e = {
        .result = 1, .t0 = 400, .peak_index = 0, .peak = 10000, .noise = 625,
        .threshold = 2500, .edge_index = 0, .edge_power = 10000, .before = 0,
        .frac = 49152, .ts_int = 511, .ts_frac = 16384,
    };
    int32_t h[112] = { 0 };
    long long k;
    int tau;

    begin("code impulse", 0);
    stim_put(400, 100, 0);
    stim_put(3000, 100, 0);
    stim_put(4453, 7, -7);
    h[0] = h[96] = h[48] = h[16] = 100;
    h[80] = h[32] = -100;

    /* T_DONE = 84 - 4 - 7 + 3 + 200 = 276, DETECT at m_last + 52 - 7 + 139 */
    configure(0, &setup);
    WRITE_OK(14, A_START_LO, 400u);
    WRITE_OK(15, A_START_HI, 0u);
    WRITE_OK(20, A_CTRL, CTRL_TIME);
    EXPECT_RUN(400, 127, 403);
    EXPECT(99, A_STATE, 1u);
    EXPECT(100, A_STATE, 2u);
    EXPECT(310, A_STATE, 3u);
    EXPECT(311, A_STATE, 4u);
    EXPECT(402, A_STATE, 4u);
    EXPECT(403, A_STATE, 0x105u);

    k = EXPECT_RESULTS(404, &e);
    for (tau = 0; tau < 112; tau++, k += 2)
        EXPECT_CIR(k, tau, h[tau], 0);
    EXPECT_CIR(k, 112, 0, 0);

    /* W = 20 reaches tap 96 first and adds 3 clocks to T_DONE. The start is
     * made from DONE with START_TIME late enough for clock 702. */
    WRITE_OK(700, A_SEARCH, 20u);
    WRITE_OK(701, A_START_LO, 3000u);
    WRITE_OK(702, A_CTRL, CTRL_TIME);
    EXPECT(702, A_STATE, 1u);
    EXPECT(703, A_RESULT, 0u);
    EXPECT(704, A_PEAK_INDEX, 0u);
    EXPECT(705, A_EDGE_INDEX, 0u);
    EXPECT(706, A_TS_LO, 511u);
    EXPECT_ERR(707, A_WINDOW);
    EXPECT_RUN(3000, 777, 1056);

    e.t0 = 3000;
    e.edge_index = 96;
    e.ts_int = 3095;
    EXPECT_RESULTS(1056, &e);

    /* A shorter symbol reads zero past its own P, whatever the last run left */
    WRITE_OK(1100, A_CODE_LEN, 1u);
    WRITE_OK(1101, A_SPACING, 16u);
    WRITE_OK(1102, A_SEARCH, 1u);
    WRITE_OK(1103, A_NOISE_WIN, 0u);
    WRITE_OK(1104, A_CTRL, CTRL_NOW);
    EXPECT_RUN(4448, 1127, 1359);
    EXPECT_CIR(1359, 5, 7, -7);
    EXPECT_CIR(1361, 0, 0, 0);
    EXPECT_CIR(1363, 80, 0, 0);
    EXPECT_CIR(1365, 96, 0, 0);
}

/* The reset code c(0) = 0 makes h zero whatever the input */
static void test_not_found_zero(void)
{
    struct expect e = { .result = 3, .t0 = 32 };

    begin("NOT_FOUND on zero CIR", 0);
    stim_put(37, 500, 500);
    WRITE_OK(0, A_CTRL, CTRL_NOW);
    EXPECT_RUN(32, 23, 255);
    EXPECT_RESULTS(255, &e);
    EXPECT_CIR(280, 5, 0, 0);
}

/* Noise window on the peak: NF = 2.0 gives T = 2 p_pk, not found, and
 * NF = 1.0 gives T = p_pk exactly, found with g = 0 */
static void test_not_found_threshold(void)
{
    struct setup setup = single_plus;
    struct expect e = {
        .result = 3, .t0 = 112, .peak_index = 10, .peak = 1250000, .noise = 1250000,
        .threshold = 2500000,
    };

    begin("NOT_FOUND above the peak", 0);
    stim_put(122, 1000, -500);
    stim_put(1246, 1000, -500);
    setup.ns = 10;
    setup.nf = 512;
    configure(0, &setup);
    WRITE_OK(20, A_CTRL, CTRL_NOW);
    EXPECT_RESULTS(275, &e);

    WRITE_OK(300, A_THRESH, 64u << 16 | 256u);
    WRITE_OK(301, A_CTRL, CTRL_NOW);
    EXPECT(302, A_RESULT, 2u);
    EXPECT_RUN(1236, 324, 556);

    e.result = 1;
    e.t0 = 1236;
    e.threshold = 1250000;
    e.edge_index = 10;
    e.edge_power = 1250000;
    e.ts_int = 1246;
    EXPECT_RESULTS(556, &e);
}

/* p(0) = 40000, p(61 .. 63) = 22500, T = 10000 (PF only), W = 3. With
 * p(60) = 0 the edge is 61 with g = floor(65536 * 12500 / 22500) = 36408,
 * at 60 + 29128 / 65536. With p(60) = 22500 too the edge stays at the
 * first tap of the window, 61, and so it does with p(60) = T = 10000. */
static void test_edge_at_start(void)
{
    struct setup setup = single_plus;
    struct expect e = {
        .result = 1, .t0 = 112, .peak_index = 0, .peak = 40000, .noise = 40000,
        .threshold = 10000, .edge_index = 61, .edge_power = 22500, .before = 0,
        .frac = 36408, .ts_int = 172, .ts_frac = 29128,
    };
    int n;

    begin("EDGE_AT_START", 0);
    stim_put(112, 200, 0);
    for (n = 61; n < 64; n++)
        stim_put(112 + n, 150, 0);
    stim_put(1232, 200, 0);
    for (n = 60; n < 64; n++)
        stim_put(1232 + n, 150, 0);
    stim_put(2432, 200, 0);
    stim_put(2432 + 60, 0, -100);
    for (n = 61; n < 64; n++)
        stim_put(2432 + n, 150, 0);

    setup.w = 3;
    setup.nf = 0;
    configure(0, &setup);
    WRITE_OK(20, A_CTRL, CTRL_NOW);
    EXPECT_RUN(112, 43, 275);
    EXPECT_RESULTS(275, &e);

    WRITE_OK(300, A_CTRL, CTRL_NOW);
    e.result = 5;
    e.t0 = 1232;
    e.before = 22500;
    e.frac = 0;
    e.ts_int = 1232 + 61;
    e.ts_frac = 0;
    EXPECT_RESULTS(300 + 8 + 15 + 232, &e);

    WRITE_OK(600, A_CTRL, CTRL_NOW);
    e.t0 = 2432;
    e.before = 10000;
    e.ts_int = 2432 + 61;
    EXPECT_RESULTS(600 + 8 + 15 + 232, &e);
}

/* Four taps of power 250000, the lowest index wins */
static void test_peak_ties(void)
{
    struct expect e = {
        .result = 1, .t0 = 112, .peak_index = 10, .peak = 250000, .noise = 0,
        .threshold = 62500, .edge_index = 10, .edge_power = 250000, .before = 0,
        .frac = 49152, .ts_int = 121, .ts_frac = 16384,
    };

    begin("peak ties", 0);
    stim_put(112 + 50, 0, -500);
    stim_put(112 + 20, 300, 400);
    stim_put(112 + 40, -500, 0);
    stim_put(112 + 10, -300, -400);
    configure(0, &single_plus);
    WRITE_OK(20, A_CTRL, CTRL_NOW);
    EXPECT_RESULTS(275, &e);
}

/* N = 128 symbols of (2047, -2048) at n = 7 give A(7) = (262016, -262144),
 * whose magnitudes OR to 262143, 18 bits, so s = 1 and h'(7) = (131008,
 * -131072), p(7) = 0x7_FF00_1000. A(3) = (-3, 5) from the first symbol only
 * shifts to (-2, 2), p(3) = 8, and the noise window 2, 3 gives q = 4.
 * T = p / 4 = 0x1_FFC0_0400. With N = 64, A(7) = (131008, -131072) has an OR
 * of 131071, 17 bits, so s = 0 with the same peak and q = 34 / 2. */
static void test_scale(void)
{
    struct setup setup = single_plus;
    struct expect e = {
        .result = 1, .scale = 1, .t0 = 112, .peak_index = 7, .peak = 0x7FF001000ull,
        .noise = 4, .threshold = 0x1FFC00400ull, .edge_index = 7,
        .edge_power = 0x7FF001000ull, .before = 0, .frac = 49152, .ts_int = 118,
        .ts_frac = 16384,
    };
    long long k;
    int s;

    begin("scale", 0);
    for (s = 0; s < 128; s++)
        stim_put(112 + 64 * s + 7, 2047, -2048);
    stim_put(112 + 3, -3, 5);
    for (s = 0; s < 64; s++)
        stim_put(9632 + 64 * s + 7, 2047, -2048);
    stim_put(9632 + 3, -3, 5);

    setup.n = 128;
    setup.ns = 2;
    setup.nl = 1;
    configure(0, &setup);
    WRITE_OK(20, A_CTRL, CTRL_NOW);
    EXPECT_RUN(112, 2075, 2307);
    k = EXPECT_RESULTS(2307, &e);
    EXPECT_CIR(k, 7, 262016, -262144);
    EXPECT_CIR(k + 2, 3, -3, 5);

    WRITE_OK(2399, A_SYMBOLS, 64u);
    WRITE_OK(2400, A_CTRL, CTRL_NOW);
    EXPECT_RUN(9632, 3431, 3663);
    e.scale = 0;
    e.t0 = 9632;
    e.noise = 17;
    e.ts_int = 9638;
    k = EXPECT_RESULTS(3663, &e);
    EXPECT_CIR(k, 7, 131008, -131072);
    EXPECT_CIR(k + 2, 3, -3, 5);
}

/* Four symbols: A(5) = 1 + 2 + 3 + 4, the last sample of the run (lane 3)
 * counts, the samples just before and after do not. The second run has
 * c(0) = -1, so h = -A. */
static void test_accumulation(void)
{
    long long k;
    int s;

    begin("accumulation", 0);
    for (s = 0; s < 4; s++)
        stim_put(112 + 64 * s + 5, s + 1, -(s + 1));
    stim_put(112 + 255, 7, 7);
    stim_put(111, 2000, 0);
    stim_put(112 + 256, 2000, 0);
    stim_put(112 + 256 + 5, 2000, 0);
    for (s = 0; s < 4; s++)
        stim_put(1636 + 64 * s + 5, s + 1, -(s + 1));
    stim_put(1636 + 255, 7, 7);

    k = configure(0, &single_plus);
    WRITE_OK(k, A_SYMBOLS, 4u);
    WRITE_OK(20, A_CTRL, CTRL_NOW);
    EXPECT_RUN(112, 91, 323);
    EXPECT(323, A_PEAK_INDEX, 5u);
    EXPECT(324, A_PEAK_LO, 200u);
    EXPECT_CIR(325, 5, 10, -10);
    EXPECT_CIR(327, 63, 7, 7);
    EXPECT_CIR(329, 0, 0, 0);
    EXPECT_CIR(331, 4, 0, 0);

    WRITE_OK(400, A_CODE0, 0x3u);
    WRITE_OK(401, A_CTRL, CTRL_NOW);
    EXPECT_RUN(1636, 472, 704);
    EXPECT(704, A_PEAK_INDEX, 5u);
    EXPECT_CIR(705, 5, -10, 10);
    EXPECT_CIR(707, 63, -7, -7);
}

/* 2,048 symbols, 32,768 words, all given ahead of the next request */
static void test_words_ahead(void)
{
    long long k;
    int s;

    begin("input words ahead of requests", 0);
    for (s = 0; s < 2048; s++)
        stim_put(112 + 64 * s + 10, 1, -1);
    k = configure(0, &single_plus);
    WRITE_OK(k, A_SYMBOLS, 2048u);
    WRITE_OK(20, A_CTRL, CTRL_NOW);
    EXPECT_RUN(112, 28 + 32768 - 1, 28 + 32768 - 1 + 232);
    EXPECT(33027, A_STATE, 0x105u);
    EXPECT(33028, A_PEAK_INDEX, 10u);
    EXPECT(33029, A_PEAK_LO, 2u * 2048 * 2048);
    EXPECT_CIR(33030, 10, 2048, -2048);
}

/* Start at clock 1,000,000,016 + 16 with START_TIME = 0x1_0000_0040 */
static void test_large_time(void)
{
    const uint64_t t0 = 0x100000040ull;
    const long long m0 = 0x40000010LL;
    struct expect e = {
        .result = 1, .t0 = t0, .peak_index = 10, .peak = 1250000, .noise = 0,
        .threshold = 312500, .edge_index = 10, .edge_power = 1250000, .before = 0,
        .frac = 49152, .ts_int = t0 + 9, .ts_frac = 16384,
    };

    begin("64-bit times", t0 - 64);
    stim_put(t0 + 10, 1000, -500);
    configure(0, &single_plus);
    WRITE_OK(14, A_START_LO, 0x40u);
    WRITE_OK(15, A_START_HI, 1u);
    WRITE_OK(16, A_CTRL, CTRL_TIME);
    EXPECT_RUN((long long)t0, m0 + 15, m0 + 15 + 232);
    EXPECT(17, A_STATE, 1u);
    skip_to(m0 - 4);
    EXPECT(m0 - 1, A_STATE, 1u);
    EXPECT(m0, A_STATE, 2u);
    EXPECT_RESULTS(m0 + 15 + 232, &e);
}

/* ----------------------------------------------------------------------------
 * Starts, refusals and aborts
 * ---------------------------------------------------------------------------- */

static void test_start_modes(void)
{
    begin("start modes", 0);
    configure(0, &single_plus);

    /* At time: LATE below 4(k + 8) = 432, CONFIG ahead of LATE */
    WRITE_OK(90, A_START_LO, 428u);
    WRITE_ERR(100, A_CTRL, CTRL_TIME);
    EXPECT(100, A_STATUS, ST_LATE);
    EXPECT(101, A_STATE, 0u);
    EXPECT_NO_RUN();
    WRITE_OK(101, A_STATUS, ST_LATE);
    WRITE_OK(102, A_START_LO, 430u);
    WRITE_ERR(110, A_CTRL, CTRL_TIME);
    EXPECT(110, A_STATUS, ST_CONFIG);
    WRITE_OK(111, A_STATUS, 0xFFFFFFFFu);

    /* Exactly 4(k + 8) is on time */
    WRITE_OK(112, A_START_LO, 512u);
    WRITE_OK(120, A_CTRL, CTRL_TIME);
    EXPECT_RUN(512, 143, 375);
    EXPECT(120, A_STATE, 1u);

    /* Second start of the next clock, and BUSY ahead of CONFIG */
    WRITE_ERR(121, A_CTRL, CTRL_NOW);
    EXPECT(121, A_STATUS, ST_BUSY);
    EXPECT_RUN(512, 143, 375);
    WRITE_OK(122, A_CODE_LEN, 0u);
    WRITE_OK(123, A_STATUS, ST_BUSY);
    WRITE_ERR(124, A_CTRL, CTRL_NOW);
    EXPECT(124, A_STATUS, ST_BUSY);
    WRITE_OK(125, A_CODE_LEN, 1u);
    WRITE_OK(126, A_STATUS, ST_BUSY);

    /* A start at m0 meets the ACCUMULATE event first */
    EXPECT(127, A_STATE, 1u);
    WRITE_ERR(128, A_CTRL, CTRL_TRIGGER);
    EXPECT(128, A_STATE, 2u);
    EXPECT(129, A_STATUS, ST_BUSY);
    WRITE_OK(130, A_STATUS, ST_BUSY);
    WRITE_ERR(374, A_CTRL, CTRL_NOW);
    WRITE_OK(375, A_STATUS, ST_BUSY);
    EXPECT(375, A_STATE, 0x105u);
    EXPECT(376, A_STATUS, ST_DONE);

    /* Now from DONE */
    WRITE_OK(400, A_CTRL, CTRL_NOW);
    EXPECT(400, A_STATE, 1u);
    EXPECT_RUN(1632, 423, 655);
    WRITE_OK(401, A_CTRL, CTRL_ABORT);
    WRITE_OK(402, A_STATUS, 0xFFFFFFFFu);

    /* Trigger: time 4 * 499 is captured at 500 ahead of the start and is
     * ignored, 4 * 500 starts the run with t0 = 4 * 508, later ones only
     * set TRIG */
    hce_cir_model_trigger(499);
    EXPECT(499, A_TRIG_LO, 0u);
    WRITE_OK(500, A_CTRL, CTRL_TRIGGER);
    EXPECT(500, A_TRIG_LO, 1996u);
    EXPECT_WAITING();
    hce_cir_model_trigger(500);
    EXPECT(501, A_TRIG_LO, 2000u);
    EXPECT_RUN(2032, 523, 755);
    EXPECT(502, A_STATUS, ST_TRIG);
    EXPECT(507, A_STATE, 1u);
    EXPECT(508, A_STATE, 2u);
    hce_cir_model_trigger(510);
    EXPECT(511, A_TRIG_LO, 2040u);
    EXPECT_RUN(2032, 523, 755);
    EXPECT(755, A_STATE, 0x105u);
    EXPECT(756, A_T0_LO, 2032u);
}

static void test_trigger_boundary(void)
{
    begin("trigger at the start clock", 0);
    configure(0, &single_plus);
    WRITE_OK(20, A_CTRL, CTRL_TRIGGER);
    hce_cir_model_trigger(20);
    EXPECT(21, A_STATE, 1u);
    EXPECT_RUN(4 * 28, 43, 275);
    EXPECT(28, A_STATE, 2u);

    /* A trigger long after the start still starts the run */
    WRITE_OK(300, A_CTRL, CTRL_TRIGGER);
    hce_cir_model_trigger(1000);
    EXPECT(1000, A_STATE, 1u);
    EXPECT_WAITING();
    EXPECT(1001, A_STATE, 1u);
    EXPECT_RUN(4 * 1008, 1023, 1255);
}

static void test_config_ranges(void)
{
    struct bad { int addr; uint32_t value; uint32_t restore; const char *what; };
    static const struct bad bad[] = {
        { A_CODE_LEN,  0,          1,  "K = 0" },
        { A_SPACING,   0,          16, "S = 0" },
        { A_SPACING,   17,         16, "S = 17" },
        { A_SPACING,   8,          16, "P = 32" },
        { A_SYMBOLS,   0,          1,  "N = 0" },
        { A_SYMBOLS,   4097,       1,  "N = 4097" },
        { A_NOISE_WIN, 64,         0,  "NS = P" },
        { A_NOISE_WIN, 11u << 16,  0,  "NL = 11" },
        { A_NOISE_WIN, 7u << 16,   0,  "2^NL > P" },
        { A_SEARCH,    0,          1,  "W = 0" },
        { A_SEARCH,    33,         1,  "W > P / 2" },
        { A_SEARCH,    1024,       1,  "W = 1024 stored as 0" },
    };
    struct good { int addr; uint32_t value; uint32_t restore; const char *what; };
    static const struct good good[] = {
        { A_SYMBOLS,   4096,       1,  "N = 4096" },
        { A_NOISE_WIN, 63,         0,  "NS = P - 1" },
        { A_NOISE_WIN, 6u << 16,   0,  "2^NL = P" },
        { A_SEARCH,    32,         1,  "W = P / 2" },
        { A_THRESH,    0,          0x00400300u, "NF = PF = 0" },
    };
    long long k;
    unsigned i;

    begin("configuration ranges", 0);
    k = configure(0, &single_plus);

    for (i = 0; i < sizeof bad / sizeof bad[0]; i++, k += 6) {
        WRITE_OK(k, bad[i].addr, bad[i].value);
        CHECK(wr(k + 1, A_CTRL, CTRL_NOW) == SLVERR, "%s accepted", bad[i].what);
        CHECK(rd(k + 1, A_STATUS, &(int){ 0 }) == ST_CONFIG, "%s: STATUS", bad[i].what);
        EXPECT(k + 2, A_STATE, 0u);
        WRITE_OK(k + 3, A_STATUS, ST_CONFIG);
        WRITE_OK(k + 4, bad[i].addr, bad[i].restore);
    }
    EXPECT_NO_RUN();

    for (i = 0; i < sizeof good / sizeof good[0]; i++, k += 6) {
        WRITE_OK(k, good[i].addr, good[i].value);
        CHECK(wr(k + 1, A_CTRL, CTRL_NOW) == OKAY, "%s refused", good[i].what);
        EXPECT(k + 2, A_STATE, 1u);
        WRITE_OK(k + 3, A_CTRL, CTRL_ABORT);
        WRITE_OK(k + 4, good[i].addr, good[i].restore);
    }
    EXPECT(k, A_STATUS, 0u);

    /* Largest symbol: K = 32, S = 16, P = 2048, W = 1023, T_DONE = 1536 -
     * 48 + 256 + 200 = 1944 */
    WRITE_OK(k, A_CODE_LEN, 32u);
    WRITE_OK(k + 1, A_SEARCH, 1023u);
    WRITE_OK(k + 2, A_CTRL, CTRL_NOW);
    EXPECT_RUN(4 * (k + 10), k + 10 + 511, k + 10 + 511 + 1944);
    WRITE_OK(k + 3, A_CTRL, CTRL_ABORT);

    /* K = 127, S = 5 gives P = 2540 */
    WRITE_OK(k + 4, A_CODE_LEN, 127u);
    WRITE_OK(k + 5, A_SPACING, 5u);
    WRITE_ERR(k + 6, A_CTRL, CTRL_NOW);
    EXPECT(k + 7, A_STATUS, ST_CONFIG);

    /* K = 127, S = 4 gives P = 2032, so W is at most 1016 */
    WRITE_OK(k + 8, A_SPACING, 4u);
    WRITE_OK(k + 9, A_STATUS, ST_CONFIG);
    WRITE_ERR(k + 10, A_CTRL, CTRL_NOW);
    EXPECT(k + 11, A_STATUS, ST_CONFIG);
    WRITE_OK(k + 12, A_STATUS, ST_CONFIG);
    WRITE_OK(k + 13, A_SEARCH, 1016u);
    WRITE_OK(k + 14, A_CTRL, CTRL_NOW);
    EXPECT(k + 15, A_STATUS, 0u);
    EXPECT_RUN(4 * (k + 22), k + 22 + 507, k + 22 + 507 + 3 * 508 - 4 - 127 + 255 + 200);
    WRITE_OK(k + 16, A_CTRL, CTRL_ABORT);

    /* Time mode with START_TIME not a multiple of 4 */
    WRITE_OK(k + 17, A_START_LO, 0x10002u);
    WRITE_ERR(k + 18, A_CTRL, CTRL_TIME);
    EXPECT(k + 19, A_STATUS, ST_CONFIG);
}

static void test_abort(void)
{
    struct expect e = {
        .result = 1, .t0 = 1236, .peak_index = 20, .peak = 250000, .noise = 0,
        .threshold = 62500, .edge_index = 20, .edge_power = 250000, .before = 0,
        .frac = 49152, .ts_int = 1255, .ts_frac = 16384,
    };
    long long k;

    begin("abort", 0);
    stim_put(192 + 10, 1000, -500);
    stim_put(1236 + 20, 300, 400);
    stim_put(4832 + 10, 1000, -500);
    configure(0, &single_plus);

    /* Armed trigger start */
    WRITE_OK(20, A_CTRL, CTRL_TRIGGER);
    WRITE_OK(22, A_CTRL, CTRL_ABORT);
    EXPECT(22, A_STATE, 0u);
    EXPECT_NO_RUN();
    hce_cir_model_trigger(30);
    EXPECT(31, A_STATUS, ST_TRIG);
    EXPECT(32, A_STATE, 0u);
    EXPECT_NO_RUN();
    WRITE_OK(33, A_STATUS, ST_TRIG);

    /* ACCUMULATE, then a run whose A(10) must not hold the old sample */
    WRITE_OK(40, A_CTRL, CTRL_NOW);
    EXPECT(54, A_STATE, 2u);
    WRITE_OK(55, A_CTRL, CTRL_ABORT);
    EXPECT(55, A_STATE, 0u);
    EXPECT_ERR(299, A_WINDOW);
    EXPECT(300, A_STATUS, 0u);
    WRITE_OK(301, A_CTRL, CTRL_NOW);
    EXPECT_RUN(1236, 324, 556);
    k = EXPECT_RESULTS(556, &e);
    EXPECT_CIR(k, 10, 0, 0);
    WRITE_OK(k + 2, A_STATUS, ST_DONE);

    /* CORRELATE and DETECT */
    WRITE_OK(600, A_CTRL, CTRL_NOW);
    EXPECT(699, A_STATE, 3u);
    WRITE_OK(700, A_CTRL, CTRL_ABORT);
    EXPECT(856, A_STATE, 0u);
    EXPECT(857, A_STATUS, 0u);
    EXPECT(858, A_RESULT, 0u);
    WRITE_OK(900, A_CTRL, CTRL_NOW);
    EXPECT(1077, A_STATE, 4u);
    WRITE_OK(1100, A_CTRL, CTRL_ABORT);
    EXPECT(1100, A_STATE, 0u);
    EXPECT(1160, A_STATUS, 0u);
    EXPECT(1161, A_PEAK_INDEX, 20u);

    /* DONE */
    WRITE_OK(1200, A_CTRL, CTRL_NOW);
    EXPECT(1455, A_STATE, 0x105u);
    EXPECT(1456, A_PEAK_INDEX, 10u);
    WRITE_OK(1460, A_CTRL, CTRL_ABORT);
    EXPECT(1460, A_STATE, 0u);
    EXPECT(1461, A_RESULT, 0u);
    EXPECT(1462, A_PEAK_INDEX, 10u);
    EXPECT_ERR(1463, A_WINDOW + 80);
    EXPECT_NO_RUN();
    WRITE_OK(1464, A_STATUS, ST_DONE);

    /* Abort in the clock of DONE: DONE publishes a zero-input run first */
    WRITE_OK(1500, A_CTRL, CTRL_NOW);
    EXPECT_RUN(6032, 1523, 1755);
    WRITE_OK(1755, A_CTRL, CTRL_ABORT);
    EXPECT(1755, A_STATUS, ST_DONE);
    EXPECT(1756, A_STATE, 0u);
    EXPECT(1757, A_RESULT, 2u);
    EXPECT(1758, A_EDGE_INDEX, 0u);
    EXPECT(1759, A_T0_LO, 6032u);
    EXPECT_ERR(1760, A_WINDOW);

    /* ABORT with a START field, and a start right after an abort */
    WRITE_OK(1800, A_CTRL, CTRL_ABORT | CTRL_NOW);
    EXPECT(1800, A_STATE, 0u);
    EXPECT_NO_RUN();
    WRITE_OK(1900, A_CTRL, CTRL_NOW);
    WRITE_OK(1901, A_CTRL, CTRL_ABORT);
    WRITE_OK(1902, A_CTRL, CTRL_NOW);
    EXPECT_RUN(4 * 1910, 1925, 2157);
}

/* K = 2, S = 8, code + -, impulse of 100 at n = 0: h(0) = 100 and
 * h(32) = -100. T_DONE = 48 - 8 - 2 + 1 + 200 = 239. */
static void test_config_before_start(void)
{
    struct expect e = {
        .result = 1, .t0 = 124, .peak_index = 0, .peak = 10000, .noise = 10000,
        .threshold = 2500, .edge_index = 0, .edge_power = 10000, .before = 0,
        .frac = 49152, .ts_int = 187, .ts_frac = 16384,
    };
    long long k;

    begin("configuration write before a start", 0);
    stim_put(124, 100, 0);
    configure(0, &single_plus);
    WRITE_OK(19, A_THRESH, 64u << 16);
    WRITE_OK(20, A_CODE_LEN, 2u);
    WRITE_OK(21, A_SPACING, 8u);
    WRITE_OK(22, A_CODE0, 0xDu);
    WRITE_OK(23, A_CTRL, CTRL_NOW);
    WRITE_OK(24, A_CODE_LEN, 1u);
    WRITE_OK(25, A_SPACING, 16u);
    EXPECT_RUN(124, 46, 285);
    EXPECT(284, A_STATE, 4u);
    EXPECT(285, A_STATE, 0x105u);
    k = EXPECT_RESULTS(286, &e);
    EXPECT_CIR(k, 0, 100, 0);
    EXPECT_CIR(k + 2, 32, -100, 0);
    EXPECT_CIR(k + 4, 64, 0, 0);

    WRITE_OK(400, A_SEARCH, 0u);
    WRITE_ERR(401, A_CTRL, CTRL_NOW);
    EXPECT(401, A_STATUS, ST_DONE | ST_CONFIG);
    WRITE_OK(402, A_SEARCH, 1u);
    WRITE_OK(403, A_CTRL, CTRL_NOW);
    EXPECT_RUN(4 * 411, 426, 658);
}

/* K = 3, S = 8, W = 40: DETECT at m_last + 40 - 3 + 139, T_DONE = 72 - 8 -
 * 3 + 11 + 200 = 272. K = 1, S = 16, W = 4: T_DONE = 48 - 17 + 2 + 200. */
static void test_done_clock(void)
{
    long long k;

    begin("DONE clock", 0);
    k = configure(0, &single_plus);
    WRITE_OK(k, A_IRQ_EN, ST_DONE);
    WRITE_OK(16, A_CODE_LEN, 3u);
    WRITE_OK(17, A_SPACING, 8u);
    WRITE_OK(18, A_SEARCH, 40u);
    WRITE_OK(20, A_CTRL, CTRL_NOW);
    EXPECT_RUN(112, 51, 323);
    EXPECT(51, A_STATE, 2u);
    EXPECT(52, A_STATE, 3u);
    EXPECT(226, A_STATE, 3u);
    EXPECT(227, A_STATE, 4u);
    EXPECT(322, A_STATE, 4u);
    CHECK(irq_at(322) == 0, "irq before DONE");
    EXPECT(323, A_STATE, 0x105u);
    CHECK(irq_at(323) == 1, "irq at DONE");

    /* A clear in the clock of DONE takes it, one a clock before does not */
    WRITE_OK(330, A_CODE_LEN, 1u);
    WRITE_OK(331, A_SPACING, 16u);
    WRITE_OK(332, A_SEARCH, 4u);
    WRITE_OK(333, A_STATUS, ST_DONE);
    WRITE_OK(400, A_CTRL, CTRL_NOW);
    EXPECT_RUN(1632, 423, 656);
    EXPECT(655, A_STATE, 4u);
    WRITE_OK(656, A_STATUS, ST_DONE);
    EXPECT(656, A_STATE, 0x105u);
    EXPECT(657, A_STATUS, 0u);
    CHECK(irq_at(657) == 0, "irq after a clear at DONE");

    WRITE_OK(700, A_CTRL, CTRL_NOW);
    EXPECT_RUN(2832, 723, 956);
    WRITE_OK(955, A_STATUS, ST_DONE);
    EXPECT(955, A_STATUS, 0u);
    EXPECT(956, A_STATUS, ST_DONE);
}

static void test_interrupt(void)
{
    begin("interrupt enable", 0);
    configure(0, &single_plus);
    WRITE_OK(19, A_START_LO, 2u);
    WRITE_ERR(20, A_CTRL, CTRL_TIME);
    CHECK(irq_at(20) == 0, "irq with IRQ_EN clear");
    WRITE_OK(21, A_IRQ_EN, ST_LATE | ST_BUSY);
    CHECK(irq_at(21) == 0, "irq on another flag");
    WRITE_OK(22, A_IRQ_EN, ST_CONFIG);
    CHECK(irq_at(22) == 1, "irq from CONFIG in the clock of IRQ_EN");
    hce_cir_model_trigger(25);
    WRITE_OK(23, A_IRQ_EN, ST_TRIG);
    CHECK(irq_at(23) == 0, "irq before TRIG");
    CHECK(irq_at(25) == 0, "irq before the capture clock");
    CHECK(irq_at(26) == 1, "irq at the capture clock");
    CHECK(irq_at(24) == 0, "irq history");
    CHECK(irq_at(22) == 1, "irq history");
    WRITE_OK(30, A_STATUS, ST_TRIG);
    CHECK(irq_at(30) == 0, "irq after clear");
}

static void test_reset_mid_run(void)
{
    begin("reset in a run", 0);
    configure(0, &single_plus);
    WRITE_OK(20, A_IRQ_EN, ST_DONE);
    WRITE_OK(21, A_CTRL, CTRL_NOW);
    EXPECT(40, A_STATE, 2u);

    hce_cir_model_reset();
    fed = 0;
    EXPECT_NO_RUN();
    EXPECT(0, A_STATE, 0u);
    EXPECT(1, A_CODE_LEN, 1u);
    EXPECT(2, A_IRQ_EN, 0u);
    EXPECT(400, A_STATUS, 0u);
    EXPECT(401, A_RESULT, 0u);
    EXPECT(402, A_COUNT_LO, 1608u);
    EXPECT_ERR(403, A_WINDOW);
}

/* ----------------------------------------------------------------------------
 * Main
 * ---------------------------------------------------------------------------- */

int main(void)
{
    test_reset_values();
    test_access_types();
    test_count_and_trigger();
    test_single_impulse();
    test_code_impulse();
    test_not_found_zero();
    test_not_found_threshold();
    test_edge_at_start();
    test_peak_ties();
    test_scale();
    test_accumulation();
    test_words_ahead();
    test_large_time();
    test_start_modes();
    test_trigger_boundary();
    test_config_ranges();
    test_abort();
    test_config_before_start();
    test_done_clock();
    test_interrupt();
    test_reset_mid_run();

    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
