/* ============================================================================
 * hce_cir_model_dsp.c  CIR model correlation and first-path detection
 * ============================================================================ */
#include <string.h>
#include "hce_cir_model_priv.h"

/* ----------------------------------------------------------------------------
 * Run parameters
 * ---------------------------------------------------------------------------- */

int hce_cir_params_valid(const struct hce_cir_params *par)
{
    int w_max;

    if (par->k < 1 || par->k > HCE_CIR_K_MAX)
        return 0;
    if (par->s < 1 || par->s > HCE_CIR_S_MAX)
        return 0;
    if (par->p != 4 * par->k * par->s || par->p < HCE_CIR_P_MIN || par->p > HCE_CIR_P_MAX)
        return 0;
    if (par->n < 1 || par->n > HCE_CIR_N_MAX)
        return 0;
    if (par->ns < 0 || par->ns >= par->p)
        return 0;
    if (par->nl < 0 || par->nl > HCE_CIR_NL_MAX || (1 << par->nl) > par->p)
        return 0;

    w_max = par->p / 2 < HCE_CIR_W_MAX ? par->p / 2 : HCE_CIR_W_MAX;
    if (par->w < 1 || par->w > w_max)
        return 0;
    return 1;
}

long long hce_cir_done_delay(const struct hce_cir_params *par)
{
    long long k = par->k, s = par->s;

    return 3 * k * s - s - k + (par->w + 4) / 4 + HCE_CIR_F;
}

long long hce_cir_detect_delay(const struct hce_cir_params *par)
{
    long long k = par->k, s = par->s;

    return s * (2 * k - 1) - k + 139;
}

/* ----------------------------------------------------------------------------
 * Helpers
 * ---------------------------------------------------------------------------- */

/* Arithmetic right shift, spelled out so it does not rest on the compiler */
static int32_t shift_right(int32_t value, int shift)
{
    if (value >= 0)
        return value >> shift;
    return ~(~value >> shift);
}

static uint32_t ones_magnitude(int32_t value)
{
    return value < 0 ? ~(uint32_t)value : (uint32_t)value;
}

static int bit_length(uint32_t value)
{
    int length = 0;

    while (value) {
        length++;
        value >>= 1;
    }
    return length;
}

/* ----------------------------------------------------------------------------
 * Correlation, scale and power
 * ---------------------------------------------------------------------------- */

static void correlate(const struct hce_cir_params *par, const hce_cir_pair *acc, hce_cir_pair *cir)
{
    int p = par->p, d = 4 * par->s;
    int tau, i;

    for (tau = 0; tau < p; tau++) {
        int64_t sum_i = 0, sum_q = 0;
        int index = tau;

        for (i = 0; i < par->k; i++) {
            sum_i += par->code[i] * (int64_t)acc[index][0];
            sum_q += par->code[i] * (int64_t)acc[index][1];
            index += d;
            if (index >= p)
                index -= p;
        }
        cir[tau][0] = (int32_t)sum_i;
        cir[tau][1] = (int32_t)sum_q;
    }
}

static int scale_of(const hce_cir_pair *cir, int p)
{
    uint32_t any = 0;
    int tau, length;

    for (tau = 0; tau < p; tau++)
        any |= ones_magnitude(cir[tau][0]) | ones_magnitude(cir[tau][1]);
    length = bit_length(any);
    return length > HCE_CIR_SCALED_BITS - 1 ? length - (HCE_CIR_SCALED_BITS - 1) : 0;
}

/* ----------------------------------------------------------------------------
 * Results
 * ---------------------------------------------------------------------------- */

void hce_cir_compute(const struct hce_cir_params *par, uint64_t t0,
                     const hce_cir_pair *acc, hce_cir_pair *cir,
                     struct hce_cir_results *res)
{
    static uint64_t power[HCE_CIR_P_MAX];
    int p = par->p;
    int tau, u, scale, found = -1;
    uint64_t peak = 0, sum = 0, noise_part, peak_part, threshold;
    uint64_t edge_power, before_power, frac = 0, span, position;
    unsigned __int128 stamp;

    memset(res, 0, sizeof *res);
    res->t0 = t0;

    correlate(par, acc, cir);
    scale = scale_of(cir, p);
    res->scale = scale;

    /* Power and peak, the lowest index wins a tie */
    for (tau = 0; tau < p; tau++) {
        int64_t hi = shift_right(cir[tau][0], scale);
        int64_t hq = shift_right(cir[tau][1], scale);
        power[tau] = (uint64_t)(hi * hi) + (uint64_t)(hq * hq);
        if (power[tau] > peak) {
            peak = power[tau];
            res->peak_index = tau;
        }
    }
    res->peak_power = peak;

    /* Noise mean and threshold */
    for (u = 0; u < 1 << par->nl; u++)
        sum += power[(par->ns + u) % p];
    res->noise = sum >> par->nl;
    noise_part = (uint64_t)par->nf * res->noise / 256;
    peak_part = (uint64_t)par->pf * peak / 256;
    threshold = noise_part > peak_part ? noise_part : peak_part;
    res->threshold = threshold;

    if (peak == 0 || threshold > peak) {
        res->not_found = 1;
        return;
    }

    /* Search back from the peak */
    for (u = 0; u <= par->w && found < 0; u++) {
        tau = ((res->peak_index - par->w + u) % p + p) % p;
        if (power[tau] >= threshold)
            found = tau;
    }
    edge_power = power[found];
    before_power = power[(found + p - 1) % p];
    if (before_power < threshold)
        frac = ((edge_power - threshold) << 16) / (edge_power - before_power);
    else
        res->edge_at_start = 1;

    res->edge_index = found;
    res->edge_power = edge_power;
    res->before_power = before_power;
    res->edge_frac = (uint32_t)frac;

    /* Timestamp, 64 integer and 16 fraction bits */
    span = (uint64_t)p << 16;
    position = (((uint64_t)found << 16) + span - frac) % span;
    stamp = ((unsigned __int128)t0 << 16) + position;
    res->ts_frac = (uint32_t)(stamp & 0xFFFFu);
    res->ts_int = (uint64_t)(stamp >> 16);
}
