/* ============================================================================
 * hce_cir_model_priv.h  CIR model state shared between its files
 * ============================================================================ */
#ifndef HCE_CIR_MODEL_PRIV_H
#define HCE_CIR_MODEL_PRIV_H

#include <stdint.h>
#include "hce_cir_model.h"

/* ----------------------------------------------------------------------------
 * Constants of the specification
 * ---------------------------------------------------------------------------- */
#define HCE_CIR_ID_VALUE      0x48434952u
#define HCE_CIR_L0            8
#define HCE_CIR_L1            8
#define HCE_CIR_F             200
#define HCE_CIR_K_MAX         127
#define HCE_CIR_S_MAX         16
#define HCE_CIR_P_MIN         64
#define HCE_CIR_P_MAX         2048
#define HCE_CIR_N_MAX         4096
#define HCE_CIR_NL_MAX        10
#define HCE_CIR_W_MAX         1023
#define HCE_CIR_SCALED_BITS   18

/* Phases */
#define HCE_CIR_IDLE          0
#define HCE_CIR_ARMED         1
#define HCE_CIR_ACCUMULATE    2
#define HCE_CIR_CORRELATE     3
#define HCE_CIR_DETECT        4
#define HCE_CIR_DONE          5

/* Start modes */
#define HCE_CIR_START_NOW     1
#define HCE_CIR_START_TIME    2
#define HCE_CIR_START_TRIGGER 3

/* STATUS bits */
#define HCE_CIR_ST_DONE       0
#define HCE_CIR_ST_BUSY       1
#define HCE_CIR_ST_CONFIG     2
#define HCE_CIR_ST_LATE       3
#define HCE_CIR_ST_TRIG       4
#define HCE_CIR_STATUS_MASK   0x1Fu

/* ----------------------------------------------------------------------------
 * Run parameters and results
 * ---------------------------------------------------------------------------- */
struct hce_cir_params {
    int      k;
    int      s;
    int      p;
    int      n;
    int      ns;
    int      nl;
    int      w;
    uint32_t nf;
    uint32_t pf;
    int8_t   code[HCE_CIR_K_MAX];
};

struct hce_cir_results {
    int      not_found;
    int      edge_at_start;
    int      scale;
    uint64_t t0;
    int      peak_index;
    uint64_t peak_power;
    uint64_t noise;
    uint64_t threshold;
    int      edge_index;
    uint64_t edge_power;
    uint64_t before_power;
    uint32_t edge_frac;
    uint64_t ts_int;
    uint32_t ts_frac;
};

/* Accumulated symbol and CIR, I in [0] and Q in [1] */
typedef int32_t hce_cir_pair[2];

/* Checks the ranges a start checks; 1 when the run is valid */
int  hce_cir_params_valid(const struct hce_cir_params *par);

/* T_DONE of a run, in clocks after m_last */
long long hce_cir_done_delay(const struct hce_cir_params *par);

/* Offset of DETECT from m_last */
long long hce_cir_detect_delay(const struct hce_cir_params *par);

/* CIR and results of an accumulated symbol */
void hce_cir_compute(const struct hce_cir_params *par, uint64_t t0,
                     const hce_cir_pair *acc, hce_cir_pair *cir,
                     struct hce_cir_results *res);

#endif
