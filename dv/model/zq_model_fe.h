#ifndef ZQ_MODEL_FE_H
#define ZQ_MODEL_FE_H

/* Every function here can be imported over DPI-C with the type mapping given
 * in zq_model.h. A cycle counts rising edges from reset release, as the
 * feedline counts them, and sample 4c + l is lane l of the word of cycle c. */

#ifdef __cplusplus
extern "C" {
#endif

/* CONSTANTS */
#define ZQM_FE_TONES      8
#define ZQM_FE_LANES      4
#define ZQM_FE_TAPS       256
#define ZQM_FE_BANKS      2
#define ZQM_FE_D_MIN      4
#define ZQM_FE_D_MAX      64
#define ZQM_FE_W_MIN      240
#define ZQM_FE_W_MAX      4800
#define ZQM_FE_SHIFT_MAX  47
#define ZQM_FE_QUEUE      4

/* ---------------------------------------------------------------------------
 * DATAPATH STEPS (bit exact, no state)
 * ------------------------------------------------------------------------- */

/* QW[j] of the quarter-wave table, j from 0 to 255 (0 outside) */
int zqm_fe_qw(int j);

/* sin and cos of phase p (2^-32 cycle), s16, clamped to +-32767 */
void zqm_fe_lo(unsigned int phase, int *sin_out, int *cos_out);

/* mixed sample of an s14 sample x at phase p: mi and mq, s16 */
void zqm_fe_mix(int x, unsigned int phase, int *mi, int *mq);

/* I or Q of a window from one s48 part of A and the shift s */
int zqm_fe_output(long long value, int shift);

/* ---------------------------------------------------------------------------
 * WINDOW COMPUTATION
 *
 * x holds the window's samples 0 to B*D - 1. taps_i and taps_q hold the 256
 * taps of one tone. Returns 0, or -1 on settings out of range.
 * ------------------------------------------------------------------------- */

int zqm_fe_window_tone(const int *x, int decim, int boxcars, unsigned int freq,
                       unsigned int phase, const int *taps_i, const int *taps_q,
                       int kernel_len, int shift, int *i, int *q, long long *re,
                       long long *im);

/* The same chain in double precision: an ideal LO of amplitude 32767, the
 * mixer's 2^-13 scale, no rounding anywhere. re and im are A before the
 * output shift. */
void zqm_fe_window_tone_double(const int *x, int decim, int boxcars, unsigned int freq,
                               unsigned int phase, const int *taps_i, const int *taps_q,
                               int kernel_len, double *re, double *im);

/* ---------------------------------------------------------------------------
 * FEEDLINE MODEL
 *
 * Settings are applied as the feedline's inputs change. A window is computed
 * when the word holding its last sample is given, with the taps, K and SHIFT
 * of its bank at that time. Calls for one cycle come in this order:
 * zqm_fe_trigger (when a trigger is accepted), then zqm_fe_word.
 * ------------------------------------------------------------------------- */

/* Reset: windows and E cleared, the sample count back to 0. Taps, K, SHIFT
 * and the static settings are kept, as the feedline keeps them. */
void zqm_fe_reset(void);

/* Static settings D, B and ALIGN; returns -1 when out of range */
int zqm_fe_set_static(int decim, int boxcars, int align);
void zqm_fe_set_tone(int tone, unsigned int freq, unsigned int phase);
void zqm_fe_set_kernel_len(int bank, int kernel_len);
void zqm_fe_set_shift(int bank, int tone, int shift);

/* One tap of one tone, {wq, wi} as on the firmware port */
void zqm_fe_tap_write(int bank, int tap, int tone, unsigned int wdata);
unsigned int zqm_fe_tap_read(int bank, int tap, int tone);

/* Trigger accepted at cycle with start lane and bank: *timestamp gets S.
 * Returns 1 for OVERRUN, 0 for a window. */
int zqm_fe_trigger(unsigned long long cycle, int lane, int bank,
                   unsigned long long *timestamp);

/* Sample word of cycle (cycles must come one after another from 0).
 * Returns the number of windows that ended in this word, or -1 when a cycle
 * is missing. */
int zqm_fe_word(unsigned long long cycle, int x0, int x1, int x2, int x3);

/* Oldest window result not yet taken: bank, I and Q of every tone, the cycle
 * of its last sample and its S. Returns 0, or -1 when none is ready. */
int zqm_fe_result(int *bank, int i[8], int q[8], unsigned long long *last_cycle,
                  unsigned long long *timestamp);

/* Windows accepted and not yet ended, and results not yet taken */
int zqm_fe_pending(void);
int zqm_fe_ready(void);

/* E, one past the last sample of the latest window since reset */
unsigned long long zqm_fe_window_end(void);

/* ---------------------------------------------------------------------------
 * RAW SAMPLE GENERATOR
 *
 * Eight tones at the carriers FREQ[t], each carrying a baseband trace of the
 * trace generator of zq_model.h (channels 0 to 7, ring-up, noise and T1 decay,
 * its 256 trace samples spread over the shot), plus white noise at the ADC,
 * quantized to s14 with clipping.
 * ------------------------------------------------------------------------- */

/* Sets up channels 0 to 7 with nstates states and condition number cond,
 * carriers from freq, tone gain (trace units to ADC LSB) and ADC noise sigma
 * in LSB. Returns 0, or -1 on bad arguments. */
int zqm_fe_gen_setup(unsigned long long seed, int nstates, double cond,
                     const unsigned int freq[8], double gain, double noise);

/* Draws a new shot on every tone, starting at sample start and lasting
 * samples. states gets the prepared state of every tone. */
int zqm_fe_gen_shot(unsigned long long start, int samples, int states[8]);

/* The four samples of cycle (cycles in increasing order) */
void zqm_fe_gen_word(unsigned long long cycle, int x[4]);

#ifdef __cplusplus
}
#endif

#endif
