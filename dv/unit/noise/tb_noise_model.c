/* ============================================================================
 * tb_noise_model.c  Noise source reference model for the unit testbench
 * ============================================================================ */
#include <stdint.h>
#include <string.h>

#include "../../model/hce_noise_table.h"

/* ----------------------------------------------------------------------------
 * Constants of the noise specification
 * ---------------------------------------------------------------------------- */
#define LCG_MULT       UINT64_C(2862933555777941757)
#define MRG_MOD        UINT64_C(2147483647)
#define MRG_A1         UINT64_C(107374182)
#define MRG_A5         UINT64_C(104480)
#define VALUES         8
#define RESET_K        (-3)
#define START_DELAY    495
#define CANCEL_WINDOW  513
#define LEVEL_LEAD     27
#define MAG_MAX        ((1 << 23) - 1)
#define QUEUE          16
#define MODELS         2

static const uint64_t lcg_add[MODELS] = {
    UINT64_C(11400714819323198549), UINT64_C(7046029254386353139)};

struct restart {
    long long k;
    uint32_t seed[4];
};

struct level_write {
    long long k;
    uint32_t level;
};

struct model {
    int output;
    int active;
    long long start;
    uint64_t x;
    uint64_t y[5]; /* y[0] = Y(n - 1) down to y[4] = Y(n - 5) */
    struct restart restarts[QUEUE];
    int restart_count;
    struct level_write levels[QUEUE];
    int level_count;
    uint32_t level;
    int values[VALUES];
};

static struct model models[MODELS];

/* ----------------------------------------------------------------------------
 * Arithmetic
 * ---------------------------------------------------------------------------- */
static int64_t floor_shift(int64_t value, int shift)
{
    int64_t scale = (int64_t)1 << shift;
    int64_t quotient = value / scale;

    if (value % scale != 0 && value < 0)
        quotient -= 1;
    return quotient;
}

static uint64_t residue(uint32_t field)
{
    return (field == MRG_MOD) ? 0 : field;
}

/* ----------------------------------------------------------------------------
 * Uniform sequence
 * ---------------------------------------------------------------------------- */
static void seed_state(struct model *m, const uint32_t *seed)
{
    m->x = ((uint64_t)seed[1] << 32) | seed[0];
    m->y[0] = residue(seed[2] & 0x7FFFFFFFu);
    m->y[1] = residue(seed[3] & 0x7FFFFFFFu);
    m->y[2] = 2 * (seed[3] >> 31) + (seed[2] >> 31);
    m->y[3] = 0;
    m->y[4] = 1;
}

static uint64_t next_z(struct model *m)
{
    uint64_t y;
    int i;

    m->x = LCG_MULT * m->x + lcg_add[m->output];
    y = (MRG_A1 * m->y[0] + MRG_A5 * m->y[4]) % MRG_MOD;
    for (i = 4; i > 0; i--)
        m->y[i] = m->y[i - 1];
    m->y[0] = y;
    return m->x + (y << 32);
}

/* ----------------------------------------------------------------------------
 * Gaussian transform and scaling
 * ---------------------------------------------------------------------------- */
static int64_t magnitude(uint64_t z)
{
    uint64_t u = z & ((UINT64_C(1) << 63) - 1);
    uint64_t f;
    int zeros = 63;
    int bit;
    int64_t tt, h, r, y;
    const int32_t *entry;

    for (bit = 62; bit >= 0; bit--) {
        if ((u >> bit) & 1) {
            zeros = 62 - bit;
            break;
        }
    }
    f = (zeros + 1 >= 63) ? 0 : (u << (zeros + 1)) & ((UINT64_C(1) << 63) - 1);
    entry = hce_noise_table[8 * zeros + (int)(f >> 60)];
    tt = 2 * (int64_t)((f >> 45) & 0x7FFF) + 1;
    h = floor_shift(entry[2] * tt, 16);
    r = entry[1] + h;
    y = entry[0] + floor_shift(r * tt, 14);
    return floor_shift(y, 4);
}

static int scale(uint64_t z, uint32_t level)
{
    int64_t g = magnitude(z);
    int64_t mantissa = level & 0xFFFF;
    int shift = 20 - (int)((level >> 16) & 0xF);
    int64_t v = floor_shift(g * mantissa + ((int64_t)1 << (shift - 1)), shift);

    if (v > MAG_MAX)
        v = MAG_MAX;
    return (z >> 63) ? -(int)v : (int)v;
}

/* ----------------------------------------------------------------------------
 * Calls from the testbench
 * ---------------------------------------------------------------------------- */
/* Reset with the seed registers at their reset values */
void tb_noise_reset(int instance, int output, int s0, int s1, int s2, int s3)
{
    struct model *m = &models[instance];

    memset(m, 0, sizeof(*m));
    m->output = output;
    m->restarts[0].k = RESET_K;
    m->restarts[0].seed[0] = (uint32_t)s0;
    m->restarts[0].seed[1] = (uint32_t)s1;
    m->restarts[0].seed[2] = (uint32_t)s2;
    m->restarts[0].seed[3] = (uint32_t)s3;
    m->restart_count = 1;
}

/* Reseed accepted at clock k, with the seed registers as they are then */
int tb_noise_reseed(int instance, long long k, int s0, int s1, int s2, int s3)
{
    struct model *m = &models[instance];
    int kept = 0;
    int i;

    for (i = 0; i < m->restart_count; i++)
        if (m->restarts[i].k < k - CANCEL_WINDOW)
            m->restarts[kept++] = m->restarts[i];
    if (kept == QUEUE)
        return 0;
    m->restarts[kept].k = k;
    m->restarts[kept].seed[0] = (uint32_t)s0;
    m->restarts[kept].seed[1] = (uint32_t)s1;
    m->restarts[kept].seed[2] = (uint32_t)s2;
    m->restarts[kept].seed[3] = (uint32_t)s3;
    m->restart_count = kept + 1;
    return 1;
}

/* NOISE_LEVEL write accepted at clock k */
int tb_noise_level(int instance, long long k, int level)
{
    struct model *m = &models[instance];

    if (m->level_count == QUEUE)
        return 0;
    m->levels[m->level_count].k = k;
    m->levels[m->level_count].level = (uint32_t)level & 0xFFFFF;
    m->level_count++;
    return 1;
}

/* Noise of output clock m, called for m = 0, 1, 2 and so on */
void tb_noise_advance(int instance, long long clock)
{
    struct model *m = &models[instance];
    int i;

    while (m->level_count > 0 && m->levels[0].k <= clock + LEVEL_LEAD) {
        m->level = m->levels[0].level;
        m->level_count--;
        memmove(&m->levels[0], &m->levels[1], m->level_count * sizeof(m->levels[0]));
    }
    if (m->restart_count > 0 && m->restarts[0].k + START_DELAY == clock) {
        seed_state(m, m->restarts[0].seed);
        m->active = 1;
        m->start = clock;
        m->restart_count--;
        memmove(&m->restarts[0], &m->restarts[1], m->restart_count * sizeof(m->restarts[0]));
    }
    for (i = 0; i < VALUES; i++)
        m->values[i] = m->active ? scale(next_z(m), m->level) : 0;
}

/* Value of slot 2k (I) or 2k + 1 (Q) of lane k from the last advance */
int tb_noise_value(int instance, int slot)
{
    return models[instance].values[slot];
}

/* Index of the first value of the last advance, -1 before the first start */
long long tb_noise_index(int instance, long long clock)
{
    struct model *m = &models[instance];

    return m->active ? 8 * (clock - m->start) : -1;
}

/* Magnitude G of the Gaussian transform of Z */
int tb_noise_magnitude(long long z)
{
    return (int)magnitude((uint64_t)z);
}
