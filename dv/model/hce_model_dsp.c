/* ============================================================================
 * hce_model_dsp.c  Input history, interpolator and combiner
 * ============================================================================ */
#include <math.h>
#include <string.h>
#include "hce_model_priv.h"
#include "hce_farrow_coef.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

/* ----------------------------------------------------------------------------
 * Generated Farrow table
 * ---------------------------------------------------------------------------- */
#define FARROW_W    HCE_FARROW_TAPS
#define FARROW_M    HCE_FARROW_ORDER
#define FARROW_CFB  HCE_FARROW_COEF_FRAC
#define FARROW_H    (FARROW_W / 2 - 1)

int hce_farrow_taps(void)
{
    return FARROW_W;
}

int hce_farrow_order(void)
{
    return FARROW_M;
}

/* ----------------------------------------------------------------------------
 * Sine table
 * ---------------------------------------------------------------------------- */
static int32_t trig_table[1025];
static int     trig_ready;

static void dsp_init(void)
{
    int i;

    if (trig_ready)
        return;
    for (i = 0; i <= 1024; i++)
        trig_table[i] = (int32_t)floor(65536.0 * sin(M_PI * i / 2048.0) + 0.5);
    trig_ready = 1;
}

int hce_trig(int index)
{
    dsp_init();
    return trig_table[index];
}

void hce_sincos(uint32_t phase, int32_t *cosine, int32_t *sine)
{
    uint32_t rounded = ((phase + (1u << 19)) >> 20) & 4095u;
    int32_t  index = (int32_t)(rounded & 1023u);
    int32_t  s = trig_table[index];
    int32_t  c = trig_table[1024 - index];

    switch (rounded >> 10) {
    case 0:  *cosine =  c; *sine =  s; break;
    case 1:  *cosine = -s; *sine =  c; break;
    case 2:  *cosine = -c; *sine = -s; break;
    default: *cosine =  s; *sine = -c; break;
    }
}

/* ----------------------------------------------------------------------------
 * Input history
 * ---------------------------------------------------------------------------- */

void hce_dsp_reset(void)
{
    dsp_init();
    memset(hce_md->hist_i, 0, sizeof hce_md->hist_i);
    memset(hce_md->hist_q, 0, sizeof hce_md->hist_q);
    hce_md->hist_words[0] = 0;
    hce_md->hist_words[1] = 0;
}

/* Words never given are taken as zero once a later clock needs them. */
void hce_hist_fill(int input, int64_t word)
{
    int64_t w;
    int k;

    for (w = hce_md->hist_words[input]; w <= word; w++)
        for (k = 0; k < HCE_LANES; k++) {
            int slot = (int)((4 * w + k) & (HCE_HIST_SAMPLES - 1));
            hce_md->hist_i[input][slot] = 0;
            hce_md->hist_q[input][slot] = 0;
        }
    if (hce_md->hist_words[input] <= word)
        hce_md->hist_words[input] = word + 1;
}

/* ----------------------------------------------------------------------------
 * Interpolator
 * ---------------------------------------------------------------------------- */

static int64_t round_shift(int64_t value, int shift)
{
    if (shift <= 0)
        return value * (INT64_C(1) << -shift);
    return hce_rnd(value, shift);
}

/* Subfilter sums fit 32 bits (the self-test bounds them from the table), so
 * they are accumulated in int32_t to let the compiler vectorize. */
static void farrow(int input, int64_t sample, int64_t delay, int64_t *y_i, int64_t *y_q)
{
    int64_t whole = delay >> 40;
    int64_t u = ((delay >> 24) & 0xFFFF) - 32768;
    int64_t newest = sample - whole + FARROW_H;
    int32_t w_i[FARROW_W], w_q[FARROW_W];
    int64_t b_i[FARROW_M + 1], b_q[FARROW_M + 1];
    int64_t h_i, h_q;
    int i, m;

    for (i = 0; i < FARROW_W; i++) {
        int64_t j = newest - i;
        if (j < 0) {
            w_i[i] = 0;
            w_q[i] = 0;
        } else {
            int slot = (int)(j & (HCE_HIST_SAMPLES - 1));
            w_i[i] = hce_md->hist_i[input][slot];
            w_q[i] = hce_md->hist_q[input][slot];
        }
    }

    for (m = 0; m <= FARROW_M; m++) {
        int32_t v_i = 0, v_q = 0;
        for (i = 0; i < FARROW_W; i++) {
            v_i += hce_farrow_coef[m][i] * w_i[i];
            v_q += hce_farrow_coef[m][i] * w_q[i];
        }
        b_i[m] = round_shift(v_i, FARROW_CFB - 4);
        b_q[m] = round_shift(v_q, FARROW_CFB - 4);
    }

    h_i = b_i[FARROW_M];
    h_q = b_q[FARROW_M];
    for (m = FARROW_M - 1; m >= 0; m--) {
        h_i = hce_rnd(h_i * u, 16) + b_i[m];
        h_q = hce_rnd(h_q * u, 16) + b_q[m];
    }
    *y_i = h_i;
    *y_q = h_q;
}

/* ----------------------------------------------------------------------------
 * Combiner, one output clock of both outputs
 * ---------------------------------------------------------------------------- */

static int32_t saturate(int64_t value, int64_t *count)
{
    if (value > 32767) {
        (*count)++;
        return 32767;
    }
    if (value < -32768) {
        (*count)++;
        return -32768;
    }
    return (int32_t)value;
}

void hce_output_step(int64_t clock)
{
    const struct hce_clock *taps = &hce_md->clock[clock & (HCE_CLOCK_RING - 1)];
    int64_t launch = clock + HCE_LATENCY;
    int slot = (int)(clock & (HCE_CLOCK_RING - 1));
    int array = hce_md->build == HCE_MODEL_ARRAY;
    int saturated = 0;
    int o, k, t;

    for (o = 0; o < HCE_OUTPUTS; o++) {
        struct hce_output *out = &hce_md->out[o];
        int input = array ? 0 : o;
        int64_t sat[2] = { 0, 0 };
        int32_t nu_i[HCE_LANES], nu_q[HCE_LANES];

        /* Settings launched from this word on */
        while (out->setting_head < out->setting_tail) {
            const struct hce_setting *set = &out->setting[out->setting_head & (HCE_SETTING_RING - 1)];
            if (set->launch > launch)
                break;
            if (set->kind == HCE_SET_FORMAT)
                out->format = (int)(set->value & 1u);
            else
                out->att = set->value & 0xFFFFu;
            out->setting_head++;
        }

        hce_hist_fill(input, (4 * clock + 3 + FARROW_H) / 4);
        hce_noise_clock(o, clock, nu_i, nu_q);

        for (k = 0; k < HCE_LANES; k++) {
            int64_t sample = 4 * clock + k;
            int64_t sum_i = 0, sum_q = 0;
            int64_t z_i, z_q;

            for (t = 0; t < HCE_TAPS; t++) {
                const struct hce_lanes *lanes = &taps->tap[t];
                int64_t delay, c_i, c_q, g_i, g_q, y_i, y_q;
                uint32_t phase;
                int32_t cosine, sine;

                if (!(taps->enabled >> t & 1u) || !lanes->enable[k])
                    continue;

                delay = lanes->delay[k];
                phase = lanes->phase[k];
                if (array) {
                    delay += (int64_t)lanes->offset[o][k] << 24;
                    phase += (uint32_t)lanes->poffset[o][k] << 16;
                }

                hce_sincos(phase, &cosine, &sine);
                g_i = lanes->gain_i[k];
                g_q = lanes->gain_q[k];
                c_i = hce_rnd(g_i * cosine - g_q * sine, 16);
                c_q = hce_rnd(g_i * sine + g_q * cosine, 16);
                if (c_i == 0 && c_q == 0)
                    continue;

                farrow(input, sample, delay, &y_i, &y_q);
                sum_i += c_i * y_i - c_q * y_q;
                sum_q += c_i * y_q + c_q * y_i;
            }

            z_i = saturate(hce_rnd(sum_i * (int64_t)out->att + nu_i[k] * HCE_NOISE_ALIGN, HCE_OUT_SHIFT), &sat[0]);
            z_q = saturate(hce_rnd(sum_q * (int64_t)out->att + nu_q[k] * HCE_NOISE_ALIGN, HCE_OUT_SHIFT), &sat[1]);
            out->code_i[slot][k] = (int32_t)(out->format ? z_i + 32768 : z_i);
            out->code_q[slot][k] = (int32_t)(out->format ? z_q + 32768 : z_q);
        }

        out->sat_total[0] += sat[0];
        out->sat_total[1] += sat[1];
        out->sat_cum[slot][0] = out->sat_total[0];
        out->sat_cum[slot][1] = out->sat_total[1];
        if (sat[0] || sat[1])
            saturated = 1;
    }

    if (saturated)
        hce_status_event(HCE_ST_SAT, launch - HCE_WINDOW_SAT, launch + HCE_WINDOW_SAT, 0);
}
