#ifndef ZQ_MODEL_ADC_H
#define ZQ_MODEL_ADC_H

/*
 * Block model of the ADC build (zq_adc_top), cycle exact on the feedback ports.
 * Same DPI-C conventions as zq_model.h. Cycle c is the c-th rising edge after
 * the synchronized reset release (cycle 0 is the third edge with rst_ni high),
 * as the specification counts it.
 *
 * Per cycle c, in this order: zqma_step(c); zqma_trigger for every trigger
 * accepted at c; zqma_sample_word for every feedline (the word driven at c);
 * then, at the edge, zqma_feedback for every feedline and zqma_beat for a
 * transferred beat. The model draws the samples of every window itself, so
 * it knows each window's I and Q at the trigger's acceptance.
 *
 * Firmware writes are given after their OKAY response (write functions return
 * 1 where the range rules of the specification refuse the value).
 *
 * Timer expiry: the specification allows TIMEOUT to TIMEOUT + 24 cycles after
 * opening. The model keeps every outcome that this leaves open (an entry that
 * finds its round open or closed, a handover and so a window base that comes
 * in one of several cycles) until a feedback record, a frame, a counter, a
 * STATUS read or a trigger ready rules it out. zqma_set_timer_delay(d) moves
 * the earliest expiry to TIMEOUT + d (default 0).
 */

#ifdef __cplusplus
extern "C" {
#endif

#define ZQMA_FEEDLINES 4
#define ZQMA_TONES     8
#define ZQMA_CHANNELS  32
#define ZQMA_FB_LATENCY 35
#define ZQMA_FE_LATENCY 14
#define ZQMA_OVERRUN_FB_BOUND 1024
#define ZQMA_COUNTERS  18

void zqma_reset(void);
void zqma_set_verbose(int verbose);
void zqma_set_timer_delay(int delay);

/* 1: the resynchronisation and swap rules of the design before the
 * specification's per-feedline pairs and round condition (default 0) */
void zqma_set_old_rules(int old_rules);
int zqma_errors(void);
const char *zqma_last_error(void);

/* Samples: the traces of channel 8f + t as zqm_gen_channel last set it up,
 * tone amplitude gain (trace units to ADC LSB), ADC noise sigma in LSB. */
void zqma_gen_noise(unsigned long long seed, double gain, double noise);

/* FIRMWARE (after an OKAY response; 1 = the range rules refuse it) */
int zqma_write_map(int channel, unsigned int word);
int zqma_map_collides(int channel, unsigned int word);
int zqma_enable_allowed(void);
int zqma_write_feedline(int f, unsigned int word);
int zqma_write_timeout(unsigned int value);
int zqma_write_depth(unsigned int value);
void zqma_write_round_start(unsigned int value);
void zqma_write_freq(int channel, unsigned int value);
void zqma_write_phase(int channel, unsigned int value);
int zqma_write_kernel_len(int f, unsigned int value);
int zqma_write_out_shift(int channel, unsigned int value);
void zqma_write_tap(int f, int tap, int tone, unsigned int wdata);
void zqma_write_param(int channel, int state, int word, unsigned int value);
unsigned int zqma_read_reg(int addr, int *known);

/* OUT_OF_STEP. A W1C write of mask accepted in cycle a and answered in b,
 * after an OKAY response and before any later read is checked; the check of a
 * read whose address was accepted in cycle r (returns new errors); and the
 * bits such a read may and must show after every event so far. */
void zqma_out_of_step_clear(int mask, unsigned long long a, unsigned long long b);
int zqma_out_of_step_read(unsigned long long r, unsigned int value);
void zqma_out_of_step_bounds(unsigned long long r, int *maybe, int *sure);
int zqma_param_words(int bank, int channel, unsigned int words[12]);
void zqma_restart(void);
void zqma_enable(int on);
void zqma_clear_counters(void);

/* SWAP. zqma_swap_write in the cycle after the write's acceptance A (before the
 * triggers of the next cycle); zqma_swap_response with the response cycle; then
 * zqma_swap_resolve with R_SWAP read after an OKAY response (checks R_swap), or
 * zqma_swap_refused after SLVERR. The request takes effect in A + 5: triggers
 * accepted before take the active bank, one accepted in A + 5 is an error, and
 * later ones follow the rule. With zqma_set_old_rules the model resolves the
 * request at the response or the read, and triggers accepted until then may
 * take either bank. zqma_swap_seen tells the model a STATUS read's
 * SWAP_PENDING (completes the swap when 0). */
void zqma_swap_write(unsigned long long cycle);
int zqma_swap_response(unsigned long long response_cycle);
int zqma_swap_resolve(unsigned int r_swap, unsigned long long response_cycle);
void zqma_swap_refused(void);
int zqma_swap_pending(void);
int zqma_active_bank(void);
int zqma_swap_seen(unsigned long long cycle, int pending);
/* First cycle after the request's effect with the round condition, while pending (1) */
int zqma_swap_x(unsigned long long *x);

/* CYCLES */
void zqma_step(unsigned long long cycle);
int zqma_trigger(int f, unsigned long long cycle, int lane, int mask, int round, int final_round,
                 int prepared);
void zqma_sample_word(int f, unsigned long long cycle, int x[4]);
int zqma_feedback(int f, unsigned long long cycle, int valid, int channel, int qubit, int round,
                  unsigned int shot, unsigned long long timestamp, int status, int llr, int hard,
                  int leak, int erasure, int bank);
int zqma_beat(unsigned long long cycle, unsigned long long tdata, int tlast);

/* Room for a trigger on feedline f by the expander's rule, in the cycle last stepped to */
int zqma_room(int f);
/* The same after trig_ready_o[f] was seen: drops the outcomes it rules out, a
 * ready without room, and a ready held low with room where low_is_error */
int zqma_room_seen(int f, int ready, int low_is_error);

/* Lane whose record leaves the merge in the cycle last stepped to, or -1. The
 * records of a lane leave in their feedback order. */
int zqma_merge_leaving(void);

/* The record the model awaits on fb_o[f] in cycle (1), or none (0); for
 * debug prints and runs without a design */
int zqma_expected(int f, unsigned long long cycle, int *channel, int *round, unsigned int *shot,
                  unsigned long long *timestamp, int *status, int *llr, int *leak, int *bank);

/* I, Q, prepared label and bank of the record matched by the last zqma_feedback */
int zqma_last_record(int *channel, int *i, int *q, int *prepared, int *bank);

/* Of the same record: OVERRUN trigger, its acceptance cycle, the cycle of its
 * window's last sample and the record's place p in its window */
int zqma_last_timing(int *overrun, unsigned long long *accepted, unsigned long long *last_cycle,
                     int *position);

/* Of the same record: the generation it was tagged in, and 1 when the rules
 * left its trigger's bank open (a swap write's window or a completion that
 * may have happened), so that the design's choice was taken */
int zqma_last_generation(int *bank_open);

/* END OF TEST */
int zqma_outstanding(void);
int zqma_frames_left(void);
long long zqma_counter(int index, long long *hi);
/* A counter read of value at a quiet point (returns new errors) */
int zqma_counter_seen(int index, long long value);
/* Records awaited and rounds not yet left, as errors; returns the new ones */
int zqma_check_run(void);
int zqma_finish(void);
void zqma_summary(void);

#ifdef __cplusplus
}
#endif

#endif
