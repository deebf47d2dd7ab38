/* ============================================================================
 * tb_farrow_bank_model.c  Interpolator reference model for the bank testbench
 * ============================================================================ */
#include <stdint.h>

#include "../../model/hce_farrow_coef.h"

/* ----------------------------------------------------------------------------
 * Table access
 * ---------------------------------------------------------------------------- */
#define MODEL_TAPS  HCE_FARROW_TAPS
#define MODEL_ORDER HCE_FARROW_ORDER
#define MODEL_FRAC  HCE_FARROW_COEF_FRAC
#define MODEL_GUARD HCE_FARROW_GUARD_FRAC
#define MODEL_COEF(order, tap) (hce_farrow_coef[(order)][(tap)])

static int64_t window[MODEL_TAPS];

/* ----------------------------------------------------------------------------
 * Rounding
 * ---------------------------------------------------------------------------- */
static int64_t floor_shift(int64_t value, int shift)
{
    int64_t scale = (int64_t)1 << shift;
    int64_t quotient = value / scale;

    if (value % scale != 0 && value < 0)
        quotient -= 1;
    return quotient;
}

static int64_t rnd(int64_t value, int shift)
{
    return floor_shift(value + ((int64_t)1 << (shift - 1)), shift);
}

/* ----------------------------------------------------------------------------
 * Calls from the testbench
 * ---------------------------------------------------------------------------- */
int tb_farrow_taps(void) { return MODEL_TAPS; }
int tb_farrow_order(void) { return MODEL_ORDER; }
int tb_farrow_frac(void) { return MODEL_FRAC; }
int tb_farrow_guard(void) { return MODEL_GUARD; }
int tb_farrow_coef(int order, int tap) { return MODEL_COEF(order, tap); }

/* Window sample w(index), signed 12 bits */
void tb_farrow_set(int index, int sample)
{
    window[index] = sample;
}

/* Interpolated sample y for the fraction mu, with no width limit */
long long tb_farrow_interp(int mu)
{
    int64_t b[MODEL_ORDER + 1];
    int64_t u = (int64_t)mu - 32768;
    int64_t h;
    int order;
    int tap;

    for (order = 0; order <= MODEL_ORDER; order++) {
        int64_t v = 0;

        for (tap = 0; tap < MODEL_TAPS; tap++)
            v += (int64_t)MODEL_COEF(order, tap) * window[tap];
        b[order] = rnd(v, MODEL_FRAC - MODEL_GUARD);
    }

    h = b[MODEL_ORDER];
    for (order = MODEL_ORDER - 1; order >= 0; order--)
        h = rnd(h * u, 16) + b[order];
    return h;
}

/* Sign of the impulse response at w(index) for the fraction mu. A window of
 * full-scale samples with these signs gives the largest output. */
int tb_farrow_sign(int mu, int index)
{
    double tau = ((double)mu - 32768.0) / 65536.0;
    double power = 1.0;
    double sum = 0.0;
    int order;

    for (order = 0; order <= MODEL_ORDER; order++) {
        sum += power * MODEL_COEF(order, index);
        power *= tau;
    }
    return sum < 0.0 ? -1 : 1;
}
