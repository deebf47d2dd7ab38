/* ============================================================================
 * hce_model_cli.c  Offline runner of the reference model
 * ============================================================================ */

/* Stimulus file
 *
 * One command a line, fields separated by blanks. Numbers are decimal or
 * hexadecimal with 0x. Blank lines and lines starting with # are ignored.
 * Commands must come in nondecreasing clock order, and within one clock in
 * the order adc, write, read, trigger, irq.
 *
 *   reset    duplex|array            model back to reset, before any clock
 *   playback 0|1                     playback built (default 0)
 *   adc      <input> <m> <i0> <i1> <i2> <i3> <q0> <q1> <q2> <q3>
 *   write    <k> <addr> <data> [<strb>]      strb defaults to 0xF
 *   read     <k> <addr>
 *   trigger  <k>
 *   irq      <k>
 *   end      <k>                     last clock, default the last one seen
 *
 * Output file
 *
 *   dac   <output> <m> <i0> <i1> <i2> <i3> <q0> <q1> <q2> <q3>
 *   bresp <k> <addr> <resp>
 *   rresp <k> <addr> <resp> <data> <mask>
 *   irq   <k> <level>                1, 0, or -1 for either
 *
 * A dac line is written for both outputs of every output clock m whose word
 * is launched at E(m + L) no later than the end clock. DAC values are codes
 * of the output format (two's complement as signed, offset binary as
 * unsigned). Addresses, data and masks are written in hexadecimal. */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "hce_model.h"

#define MAX_FIELDS 12

static FILE     *out;
static long long next_dac;

static void dac_through(long long clock)
{
    int lane_i[4], lane_q[4], o;

    while (next_dac + hce_model_latency() <= clock) {
        for (o = 0; o < 2; o++) {
            if (hce_model_dac(o, next_dac, &lane_i[0], &lane_i[1], &lane_i[2], &lane_i[3],
                              &lane_q[0], &lane_q[1], &lane_q[2], &lane_q[3]) != 0) {
                fprintf(stderr, "model could not answer output %d clock %lld\n", o, next_dac);
                exit(2);
            }
            fprintf(out, "dac %d %lld %d %d %d %d %d %d %d %d\n", o, next_dac,
                    lane_i[0], lane_i[1], lane_i[2], lane_i[3],
                    lane_q[0], lane_q[1], lane_q[2], lane_q[3]);
        }
        next_dac++;
    }
}

static long long number(const char *text, int line)
{
    char *end;
    long long value = strtoll(text, &end, 0);

    if (*end) {
        fprintf(stderr, "line %d: bad number '%s'\n", line, text);
        exit(2);
    }
    return value;
}

static void need(int count, int wanted, int line)
{
    if (count < wanted) {
        fprintf(stderr, "line %d: expected %d fields\n", line, wanted);
        exit(2);
    }
}

int main(int argc, char **argv)
{
    FILE *in = stdin;
    char text[1024];
    char *field[MAX_FIELDS];
    long long last = -1, end = -1, value[MAX_FIELDS];
    int line = 0, count, i;

    out = stdout;
    if (argc > 3 || (argc > 1 && !strcmp(argv[1], "-h"))) {
        fprintf(stderr, "usage: %s [stimulus [predictions]]\n", argv[0]);
        return 2;
    }
    if (argc > 1 && strcmp(argv[1], "-") && !(in = fopen(argv[1], "r"))) {
        perror(argv[1]);
        return 2;
    }
    if (argc > 2 && !(out = fopen(argv[2], "w"))) {
        perror(argv[2]);
        return 2;
    }

    hce_model_reset(HCE_MODEL_DUPLEX);

    while (fgets(text, sizeof text, in)) {
        char *cursor = text, *token;
        long long clock;

        line++;
        count = 0;
        while (count < MAX_FIELDS && (token = strtok(cursor, " \t\r\n"))) {
            field[count++] = token;
            cursor = NULL;
        }
        if (count == 0 || field[0][0] == '#')
            continue;

        if (!strcmp(field[0], "reset")) {
            need(count, 2, line);
            hce_model_reset(!strcmp(field[1], "array") ? HCE_MODEL_ARRAY : HCE_MODEL_DUPLEX);
            next_dac = 0;
            last = -1;
            continue;
        }
        if (!strcmp(field[0], "playback")) {
            need(count, 2, line);
            hce_model_set_playback((int)number(field[1], line));
            continue;
        }

        for (i = 1; i < count; i++)
            value[i] = number(field[i], line);

        /* Words launched before this clock are final */
        clock = !strcmp(field[0], "adc") ? (need(count, 3, line), value[2]) : (need(count, 2, line), value[1]);
        if (clock < last) {
            fprintf(stderr, "line %d: clock %lld before %lld\n", line, clock, last);
            return 2;
        }
        dac_through(clock - 1);
        last = clock;

        if (!strcmp(field[0], "adc")) {
            need(count, 11, line);
            hce_model_adc((int)value[1], value[2], (int)value[3], (int)value[4], (int)value[5],
                          (int)value[6], (int)value[7], (int)value[8], (int)value[9], (int)value[10]);
        } else if (!strcmp(field[0], "write")) {
            int strobe, resp;
            need(count, 4, line);
            strobe = count > 4 ? (int)value[4] : 0xF;
            resp = hce_model_write(value[1], (int)value[2], (int)(unsigned)value[3], strobe);
            fprintf(out, "bresp %lld 0x%04llx %d\n", value[1], value[2], resp);
        } else if (!strcmp(field[0], "read")) {
            int data, mask, resp;
            need(count, 3, line);
            resp = hce_model_read(value[1], (int)value[2], &data, &mask);
            fprintf(out, "rresp %lld 0x%04llx %d 0x%08x 0x%08x\n", value[1], value[2], resp,
                    (unsigned)data, (unsigned)mask);
        } else if (!strcmp(field[0], "trigger")) {
            hce_model_trigger(value[1]);
        } else if (!strcmp(field[0], "irq")) {
            fprintf(out, "irq %lld %d\n", value[1], hce_model_irq(value[1]));
        } else if (!strcmp(field[0], "end")) {
            end = value[1];
        } else {
            fprintf(stderr, "line %d: unknown command '%s'\n", line, field[0]);
            return 2;
        }
    }

    dac_through(end >= 0 ? end : last);
    if (out != stdout)
        fclose(out);
    return 0;
}
