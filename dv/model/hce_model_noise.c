/* ============================================================================
 * hce_model_noise.c  Noise source of each output
 * ============================================================================ */
#include <stdlib.h>
#include <string.h>
#include "hce_model_priv.h"
#include "hce_noise_table.h"

#define MRG_MOD        HCE_NOISE_MRG_MOD
#define FIELD_31       0x7FFFFFFFu
#define SIGN_BIT       63
#define U_MASK         ((UINT64_C(1) << 63) - 1)
#define W_MAX          ((INT64_C(1) << 23) - 1)

static const uint64_t lcg_add[HCE_OUTPUTS] = { HCE_NOISE_LCG_ADD_0, HCE_NOISE_LCG_ADD_1 };

/* ----------------------------------------------------------------------------
 * Uniform sequence
 * ---------------------------------------------------------------------------- */

void hce_noise_seed(struct hce_noise_gen *gen, int output, const uint32_t seed[4])
{
    gen->add = lcg_add[output];
    gen->lcg = (uint64_t)seed[1] << 32 | seed[0];

    /* Y(-1) to Y(-5), newest first */
    gen->mrg[0] = (seed[2] & FIELD_31) % MRG_MOD;
    gen->mrg[1] = (seed[3] & FIELD_31) % MRG_MOD;
    gen->mrg[2] = 2 * (seed[3] >> 31) + (seed[2] >> 31);
    gen->mrg[3] = 0;
    gen->mrg[4] = 1;
}

uint64_t hce_noise_next(struct hce_noise_gen *gen)
{
    uint64_t y;

    gen->lcg = gen->lcg * HCE_NOISE_LCG_MULT + gen->add;
    y = ((uint64_t)HCE_NOISE_MRG_A1 * gen->mrg[0] + (uint64_t)HCE_NOISE_MRG_A5 * gen->mrg[4]) % MRG_MOD;
    memmove(gen->mrg + 1, gen->mrg, 4 * sizeof gen->mrg[0]);
    gen->mrg[0] = (uint32_t)y;
    return gen->lcg + (y << 32);
}

/* ----------------------------------------------------------------------------
 * Gaussian transform and scaling
 * ---------------------------------------------------------------------------- */

uint32_t hce_noise_magnitude(uint64_t z)
{
    uint64_t u = z & U_MASK;
    uint64_t f = 0;
    int64_t  tt, h, r, y;
    int      lead = 63;
    int      entry;

    if (u != 0) {
        lead = __builtin_clzll(u) - 1;
        f = (u << (lead + 1)) & U_MASK;
    }
    entry = 8 * lead + (int)(f >> 60);
    tt = 2 * (int64_t)(f >> 45 & 0x7FFF) + 1;

    h = (hce_noise_table[entry][2] * tt) >> HCE_NOISE_H_SHIFT;
    r = hce_noise_table[entry][1] + h;
    y = hce_noise_table[entry][0] + ((r * tt) >> HCE_NOISE_Y_SHIFT);
    return (uint32_t)(y >> HCE_NOISE_G_SHIFT);
}

int32_t hce_noise_scale(uint64_t z, uint32_t level)
{
    uint32_t mantissa = level & 0xFFFFu;
    int      exponent = (int)(level >> 16 & 0xFu);
    int64_t  w;

    if (mantissa == 0)
        return 0;
    w = hce_rnd((int64_t)hce_noise_magnitude(z) * mantissa, 20 - exponent);
    if (w > W_MAX)
        w = W_MAX;
    return (int32_t)(z >> SIGN_BIT ? -w : w);
}

/* ----------------------------------------------------------------------------
 * Register events
 * ---------------------------------------------------------------------------- */

static void push_start(struct hce_noise *noise, int64_t clock, const uint32_t seed[4])
{
    struct hce_noise_start *start;

    if (noise->start_count == HCE_NOISE_QUEUE)
        abort();
    start = &noise->start[noise->start_count++];
    start->accepted = clock;
    start->first = clock + HCE_NOISE_START_LAG;
    memcpy(start->seed, seed, sizeof start->seed);
}

void hce_noise_reset(void)
{
    int o;

    for (o = 0; o < HCE_OUTPUTS; o++) {
        struct hce_output *out = &hce_md->out[o];

        memset(&out->noise, 0, sizeof out->noise);
        memcpy(out->seed, hce_noise_seed_reset[o], sizeof out->seed);
        push_start(&out->noise, HCE_NOISE_RESET_CLOCK, out->seed);
    }
}

/* The start of a reseed is launched at E(k + 536) and the cancel window
 * closes at k + 513, before the model computes that output clock, so a
 * cancelled start is always still queued. */
void hce_noise_reseed(int output, int64_t clock)
{
    struct hce_output *out = &hce_md->out[output];
    struct hce_noise *noise = &out->noise;

    if (noise->start_count > 0
        && clock - noise->start[noise->start_count - 1].accepted <= HCE_NOISE_CANCEL)
        noise->start_count--;
    push_start(noise, clock, out->seed);
}

void hce_noise_level(int output, int64_t clock, uint32_t level)
{
    struct hce_noise *noise = &hce_md->out[output].noise;
    struct hce_noise_change *change;

    if (noise->change_count == HCE_NOISE_QUEUE)
        abort();
    change = &noise->change[noise->change_count++];
    change->first = clock - HCE_NOISE_LEVEL_LEAD;
    change->level = level;
}

/* ----------------------------------------------------------------------------
 * Samples of one output clock
 * ---------------------------------------------------------------------------- */

void hce_noise_clock(int output, int64_t clock, int32_t nu_i[HCE_LANES], int32_t nu_q[HCE_LANES])
{
    struct hce_noise *noise = &hce_md->out[output].noise;
    int k, used = 0;

    while (noise->start_count > 0 && noise->start[0].first <= clock) {
        hce_noise_seed(&noise->gen, output, noise->start[0].seed);
        noise->running = 1;
        noise->start_count--;
        memmove(noise->start, noise->start + 1, (size_t)noise->start_count * sizeof noise->start[0]);
    }

    while (used < noise->change_count && noise->change[used].first <= clock)
        noise->level = noise->change[used++].level;
    if (used) {
        noise->change_count -= used;
        memmove(noise->change, noise->change + used, (size_t)noise->change_count * sizeof noise->change[0]);
    }

    /* The sequence advances at every level, zero included */
    for (k = 0; k < HCE_LANES; k++) {
        nu_i[k] = 0;
        nu_q[k] = 0;
        if (!noise->running)
            continue;
        nu_i[k] = hce_noise_scale(hce_noise_next(&noise->gen), noise->level);
        nu_q[k] = hce_noise_scale(hce_noise_next(&noise->gen), noise->level);
    }
}
