/* ============================================================================
 * hce_cir_model.h  CIR accumulator reference model calls
 * ============================================================================ */
#ifndef HCE_CIR_MODEL_H
#define HCE_CIR_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* AXI responses */
#define HCE_CIR_MODEL_OKAY   0
#define HCE_CIR_MODEL_SLVERR 2

/* Clocks are counted from E(0), E(m) being the edge m clocks after reset
 * ends. The events of a clock (phase changes, DONE with its results, trigger
 * capture) are applied lazily, ahead of any request of that clock or a
 * later one. */

/* Every register to its reset value, phase IDLE, clock 0. */
void hce_cir_model_reset(void);

/* ADC word sampled at E(m), lanes 0 to 3 of I and Q as 12-bit signed
 * values. Given once for every clock m, in order, before any other call
 * naming clock m. Only the words of a run are used. */
void hce_cir_model_adc(long long m, int i0, int i1, int i2, int i3,
                       int q0, int q1, int q2, int q3);

/* Trigger with trigger time 4t, seen high at E(t) by the first synchronizer
 * flop after low at E(t - 1). Its capture is an event of clock t + 1, and
 * the call comes before any call naming clock t + 1. */
void hce_cir_model_trigger(long long t);

/* Write accepted at clock k, in acceptance order. Returns the BRESP and
 * applies the effects. */
int hce_cir_model_write(long long k, int addr, int data, int strb);

/* Read accepted at clock k, after the write of the same clock if any.
 * Returns the RRESP and puts the RDATA in data. */
int hce_cir_model_read(long long k, int addr, int *data);

/* Interrupt level after the events and requests of clock x, that is
 * (STATUS & IRQ_EN) != 0. Called after the requests of clock x. Returns -1
 * for a clock more than 1,023 clocks before the latest clock handled. */
int hce_cir_model_irq(long long x);

/* Last accepted start: t0, m_last and d (the clock of DONE), or -1 while
 * not known (a trigger start whose trigger has not been captured). Returns
 * 1 when a start was accepted since reset and not aborted, else 0. */
int hce_cir_model_run(long long *t0, long long *m_last, long long *d);

#ifdef __cplusplus
}
#endif

#endif
