/* ============================================================================
 * hce_cir_model_cli.c  Offline runner of the CIR reference model
 * ============================================================================ */

/* Run file
 *
 * One keyword a line with its values, separated by blanks. Numbers are
 * decimal, or hexadecimal with 0x. Blank lines and lines starting with #
 * are ignored. Keywords may come in any order, except that x lines are
 * taken in order.
 *
 *   K    <k>              CODE_LEN, 0 to 127
 *   S    <s>              SPACING, 0 to 31
 *   N    <n>              SYMBOLS, 0 to 8191
 *   NS   <ns>             noise window start, 0 to 2047
 *   NL   <nl>             noise window length exponent, 0 to 15
 *   W    <w>              SEARCH, 0 to 1023
 *   NF   <nf>             noise factor, 0 to 65535
 *   PF   <pf>             peak factor, 0 to 255
 *   t0   <t0>             first accumulated sample, a multiple of 4 from 96
 *                         to 2^64 - 4, default 96
 *   code <c> ...          code entries -1, 0 or 1, appended in order, K in all
 *   x    <i> <q> ...      input samples from x(t0) on as I Q pairs, 12-bit
 *                         signed, N P of them in all (P = 4 K S)
 *
 * Fields outside their register width are refused. Parameters that fit
 * their registers but not the specified ranges are passed on, so the start
 * is refused with CONFIG and no results follow (the x lines are then not
 * counted).
 *
 * The run is made through the register interface: the configuration is
 * written in clocks 0 to 15, a start at time with START_TIME = t0 in clock
 * 16, the input words from clock t0 / 4 on, and the registers are read one
 * a clock from the clock of DONE.
 *
 * Output, one item a line, numbers in decimal unless shown with 0x:
 *
 *   start  <resp> 0x<status>      BRESP of the start (0 or 2) and STATUS after it
 *   run    <t0> <m_last> <d>      only for an accepted start, as are the rest
 *   state  0x<STATE>              at clock d
 *   reg    <NAME> 0x<value>       RESULT to TS_HI, in address order
 *   result <name> <value>         the results decoded from those registers:
 *                                 valid, not_found, edge_at_start, scale, t0,
 *                                 peak_index, peak_power, noise, threshold,
 *                                 edge_index, edge_power, before_power,
 *                                 edge_frac, ts_int, ts_frac
 *   h      <tau> <hI> <hQ>        CIR window, tau = 0 to P - 1, signed
 *
 * The exit status is 0 after a complete run (or a refused start), 1 when a
 * register read is refused, and 2 for a bad run file. */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "hce_cir_model.h"

#define MAX_FIELDS   4096
#define MAX_SAMPLES  (4096 * 2048)
#define SETUP_CLOCK  16

/* ----------------------------------------------------------------------------
 * Register addresses
 * ---------------------------------------------------------------------------- */
#define A_CTRL       0x0010
#define A_STATE      0x0014
#define A_STATUS     0x0020
#define A_CODE_LEN   0x0040
#define A_SPACING    0x0044
#define A_SYMBOLS    0x0048
#define A_NOISE_WIN  0x004C
#define A_SEARCH     0x0050
#define A_THRESH     0x0054
#define A_START_LO   0x0058
#define A_START_HI   0x005C
#define A_CODE0      0x0060
#define A_RESULT     0x0080
#define A_WINDOW     0x4000

static const char *const result_names[20] = {
    "RESULT", "SCALE", "T0_LO", "T0_HI", "PEAK_INDEX", "PEAK_LO", "PEAK_HI",
    "NOISE_LO", "NOISE_HI", "THRESH_LO", "THRESH_HI", "EDGE_INDEX",
    "EDGE_POWER_LO", "EDGE_POWER_HI", "BEFORE_LO", "BEFORE_HI", "EDGE_FRAC",
    "TS_FRAC", "TS_LO", "TS_HI",
};

/* ----------------------------------------------------------------------------
 * Run file
 * ---------------------------------------------------------------------------- */
struct run_file {
    long long k, s, n, ns, nl, w, nf, pf;
    uint64_t  t0;
    int       code[127];
    int       code_count;
    int16_t  *x_i;
    int16_t  *x_q;
    long      x_count;
};

static void fail(int line, const char *text, const char *field)
{
    fprintf(stderr, "line %d: %s '%s'\n", line, text, field);
    exit(2);
}

static long long number(const char *text, int line, long long low, long long high)
{
    char *end;
    long long value = strtoll(text, &end, 0);

    if (*end || end == text)
        fail(line, "bad number", text);
    if (value < low || value > high)
        fail(line, "value out of range", text);
    return value;
}

static uint64_t start_time(const char *text, int line)
{
    char *end;
    unsigned long long value = strtoull(text, &end, 0);

    if (*end || end == text || text[0] == '-')
        fail(line, "bad number", text);
    if (value % 4 || value < 4 * (SETUP_CLOCK + 8))
        fail(line, "t0 not a multiple of 4 from 96", text);
    return value;
}

static int code_entry(const char *text, int line)
{
    if (!strcmp(text, "+") || !strcmp(text, "1") || !strcmp(text, "+1"))
        return 1;
    if (!strcmp(text, "-") || !strcmp(text, "-1"))
        return -1;
    if (!strcmp(text, "0"))
        return 0;
    fail(line, "bad code entry", text);
    return 0;
}

static void read_run(FILE *in, struct run_file *run)
{
    static char text[65536];
    char *field[MAX_FIELDS];
    long long *params[8] = { &run->k, &run->s, &run->n, &run->ns, &run->nl, &run->w,
                             &run->nf, &run->pf };
    long long *param;
    int line = 0, count, i;
    int seen[8] = { 0 };
    static const char *const names[8] = { "K", "S", "N", "NS", "NL", "W", "NF", "PF" };
    static const long long highs[8] = { 127, 31, 8191, 2047, 15, 1023, 65535, 255 };

    memset(run, 0, sizeof *run);
    run->t0 = 4 * (SETUP_CLOCK + 8);
    run->x_i = malloc(MAX_SAMPLES * sizeof *run->x_i);
    run->x_q = malloc(MAX_SAMPLES * sizeof *run->x_q);
    if (!run->x_i || !run->x_q) {
        fprintf(stderr, "out of memory\n");
        exit(2);
    }

    while (fgets(text, sizeof text, in)) {
        char *cursor = text, *token;

        line++;
        if (!strchr(text, '\n') && !feof(in))
            fail(line, "line too long", "");
        count = 0;
        while ((token = strtok(cursor, " \t\r\n"))) {
            if (count == MAX_FIELDS)
                fail(line, "too many fields", token);
            field[count++] = token;
            cursor = NULL;
        }
        if (count == 0 || field[0][0] == '#')
            continue;

        param = NULL;
        for (i = 0; i < 8; i++) {
            if (!strcmp(field[0], names[i])) {
                param = params[i];
                break;
            }
        }
        if (param) {
            if (count != 2)
                fail(line, "expected one value after", field[0]);
            *param = number(field[1], line, 0, highs[i]);
            seen[i] = 1;
        } else if (!strcmp(field[0], "t0")) {
            if (count != 2)
                fail(line, "expected one value after", field[0]);
            run->t0 = start_time(field[1], line);
        } else if (!strcmp(field[0], "code")) {
            for (i = 1; i < count; i++) {
                if (run->code_count == 127)
                    fail(line, "more than 127 code entries", field[i]);
                run->code[run->code_count++] = code_entry(field[i], line);
            }
        } else if (!strcmp(field[0], "x")) {
            if (count % 2 == 0)
                fail(line, "samples not in I Q pairs", field[0]);
            for (i = 1; i < count; i += 2) {
                if (run->x_count == MAX_SAMPLES)
                    fail(line, "too many samples", field[i]);
                run->x_i[run->x_count] = (int16_t)number(field[i], line, -2048, 2047);
                run->x_q[run->x_count] = (int16_t)number(field[i + 1], line, -2048, 2047);
                run->x_count++;
            }
        } else {
            fail(line, "unknown keyword", field[0]);
        }
    }

    for (i = 0; i < 8; i++)
        if (!seen[i])
            fail(line, "missing parameter", names[i]);
    if (run->code_count != run->k) {
        fprintf(stderr, "%d code entries for K = %lld\n", run->code_count, run->k);
        exit(2);
    }
}

/* ----------------------------------------------------------------------------
 * Run
 * ---------------------------------------------------------------------------- */
static long long clock_now;

static void write_reg(int addr, uint32_t data)
{
    if (hce_cir_model_write(clock_now, addr, (int)data, 0xF) != HCE_CIR_MODEL_OKAY) {
        fprintf(stderr, "write of 0x%04x refused\n", addr);
        exit(1);
    }
    clock_now++;
}

static uint32_t read_reg(int addr)
{
    int data;

    if (hce_cir_model_read(clock_now, addr, &data) != HCE_CIR_MODEL_OKAY) {
        fprintf(stderr, "read of 0x%04x at clock %lld refused\n", addr, clock_now);
        exit(1);
    }
    clock_now++;
    return (uint32_t)data;
}

static void zero_words(long long from, long long to)
{
    long long m;

    for (m = from; m <= to; m++)
        hce_cir_model_adc(m, 0, 0, 0, 0, 0, 0, 0, 0);
}

int main(int argc, char **argv)
{
    static struct run_file run;
    FILE *in = stdin;
    uint32_t code[8] = { 0 }, reg[20], status;
    long long t0, m_last, d, m, m0, p;
    int i, resp, data;

    if (argc > 2 || (argc > 1 && !strcmp(argv[1], "-h"))) {
        fprintf(stderr, "usage: %s [run file]\n", argv[0]);
        return 2;
    }
    if (argc > 1 && strcmp(argv[1], "-") && !(in = fopen(argv[1], "r"))) {
        perror(argv[1]);
        return 2;
    }
    read_run(in, &run);

    for (i = 0; i < run.code_count; i++) {
        uint32_t entry = run.code[i] == 0 ? 0u : run.code[i] > 0 ? 1u : 3u;
        code[i / 16] |= entry << (2 * (i % 16));
    }

    /* Configuration and start */
    hce_cir_model_reset();
    zero_words(0, SETUP_CLOCK);
    clock_now = 0;
    write_reg(A_CODE_LEN, (uint32_t)run.k);
    write_reg(A_SPACING, (uint32_t)run.s);
    write_reg(A_SYMBOLS, (uint32_t)run.n);
    write_reg(A_NOISE_WIN, (uint32_t)(run.ns | run.nl << 16));
    write_reg(A_SEARCH, (uint32_t)run.w);
    write_reg(A_THRESH, (uint32_t)(run.nf | run.pf << 16));
    write_reg(A_START_LO, (uint32_t)run.t0);
    write_reg(A_START_HI, (uint32_t)(run.t0 >> 32));
    for (i = 0; i < 8; i++)
        write_reg(A_CODE0 + 4 * i, code[i]);

    resp = hce_cir_model_write(clock_now, A_CTRL, 2, 0xF);
    hce_cir_model_read(clock_now, A_STATUS, &data);
    status = (uint32_t)data;

    p = 4 * run.k * run.s;
    if (resp == HCE_CIR_MODEL_OKAY && run.x_count != run.n * p) {
        fprintf(stderr, "%ld samples for N P = %lld\n", run.x_count, run.n * p);
        return 2;
    }
    printf("start %d 0x%02x\n", resp, status);
    if (resp != HCE_CIR_MODEL_OKAY)
        return 0;

    if (!hce_cir_model_run(&t0, &m_last, &d) || m_last < 0) {
        fprintf(stderr, "accepted start has no run\n");
        return 1;
    }
    printf("run %llu %lld %lld\n", (unsigned long long)run.t0, m_last, d);

    /* Input words, the idle clocks before the run are left out */
    m0 = (long long)(run.t0 / 4);
    for (m = m0; m <= m_last; m++) {
        long n = (long)(4 * (m - m0));
        hce_cir_model_adc(m, run.x_i[n], run.x_i[n + 1], run.x_i[n + 2], run.x_i[n + 3],
                          run.x_q[n], run.x_q[n + 1], run.x_q[n + 2], run.x_q[n + 3]);
    }
    zero_words(m_last + 1, d);

    /* Registers and CIR from the clock of DONE */
    clock_now = d;
    printf("state 0x%08x\n", read_reg(A_STATE));
    for (i = 0; i < 20; i++) {
        reg[i] = read_reg(A_RESULT + 4 * i);
        printf("reg %s 0x%08x\n", result_names[i], reg[i]);
    }

    printf("result valid %u\n", reg[0] & 1u);
    printf("result not_found %u\n", reg[0] >> 1 & 1u);
    printf("result edge_at_start %u\n", reg[0] >> 2 & 1u);
    printf("result scale %u\n", reg[1]);
    printf("result t0 %llu\n", (unsigned long long)reg[3] << 32 | reg[2]);
    printf("result peak_index %u\n", reg[4]);
    printf("result peak_power %llu\n", (unsigned long long)reg[6] << 32 | reg[5]);
    printf("result noise %llu\n", (unsigned long long)reg[8] << 32 | reg[7]);
    printf("result threshold %llu\n", (unsigned long long)reg[10] << 32 | reg[9]);
    printf("result edge_index %u\n", reg[11]);
    printf("result edge_power %llu\n", (unsigned long long)reg[13] << 32 | reg[12]);
    printf("result before_power %llu\n", (unsigned long long)reg[15] << 32 | reg[14]);
    printf("result edge_frac %u\n", reg[16]);
    printf("result ts_int %llu\n", (unsigned long long)reg[19] << 32 | reg[18]);
    printf("result ts_frac %u\n", reg[17]);

    for (i = 0; i < p; i++) {
        int32_t hi = (int32_t)read_reg(A_WINDOW + 8 * i);
        int32_t hq = (int32_t)read_reg(A_WINDOW + 8 * i + 4);
        printf("h %d %d %d\n", i, hi, hq);
    }
    return 0;
}
