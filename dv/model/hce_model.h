/* ============================================================================
 * hce_model.h  Reference model calls for the testbench
 * ============================================================================ */
#ifndef HCE_MODEL_H
#define HCE_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Builds */
#define HCE_MODEL_DUPLEX 0
#define HCE_MODEL_ARRAY  1

/* AXI responses */
#define HCE_MODEL_OKAY   0
#define HCE_MODEL_SLVERR 2

/* Every call carries the clock k of its event, counted from E(0). Calls are
 * made in nondecreasing k. Within one clock the order is: ADC words, then
 * writes, then reads, then trigger, then DAC queries. */

/* Model state back to reset; k = 0 is E(0) of the new reset. */
void hce_model_reset(int build);

/* ADC word m of an input (Duplex: 0 = a, 1 = b; Array: 0), lanes 0 to 3. */
void hce_model_adc(int input, long long m,
                   int i0, int i1, int i2, int i3,
                   int q0, int q1, int q2, int q3);

/* AXI4-Lite write accepted at clock k; returns the expected BRESP. */
int hce_model_write(long long k, int addr, int data, int strb);

/* AXI4-Lite read accepted at clock k; returns the expected RRESP. data gets
 * the expected value, and mask the bits whose value is decided (a flag or
 * count whose event lies between its earliest and latest clock is not). */
int hce_model_read(long long k, int addr, int *data, int *mask);

/* Trigger seen rising at E(k) by the first synchronizer flop. */
void hce_model_trigger(long long k);

/* Expected DAC word of output clock m (launched at E(m + L)), as DAC codes.
 * Output 0: Duplex dac_b, Array dac_0. Output 1: Duplex dac_a, Array dac_1.
 * Called only once every ADC word up to m + L and every event up to clock
 * m + L has been given. Returns 0, or -1 when the model cannot answer. */
int hce_model_dac(int output, long long m,
                  int *i0, int *i1, int *i2, int *i3,
                  int *q0, int *q1, int *q2, int *q3);

/* Expected interrupt line at clock k: 1 high, 0 low, -1 either. */
int hce_model_irq(long long k);

/* Latency L of the specification. */
int hce_model_latency(void);

/* ----------------------------------------------------------------------------
 * Additions to the call interface
 * ---------------------------------------------------------------------------- */

/* Playback and scenario RAM built (1), or answered with SLVERR as before
 * they are built (0, the default). In the second case a write to their
 * addresses also sets PROG_ERR, and whether a read does is left open.
 * Kept across hce_model_reset. */
void hce_model_set_playback(int built);

/* 0 when the outcome of the last hce_model_write depended on scenario RAM
 * words not written since reset (arming a bank whose last record is
 * unknown), 1 otherwise. */
int hce_model_write_decided(void);
#ifdef __cplusplus
}
#endif

#endif
