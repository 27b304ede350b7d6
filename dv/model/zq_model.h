#ifndef ZQ_MODEL_H
#define ZQ_MODEL_H

/*
 * Reference model of Zapateado-QRD.
 *
 * Every function can be imported over SystemVerilog DPI-C. Only these C types
 * appear in the signatures, with their SV counterparts:
 *
 *   int                 int
 *   unsigned int        int unsigned
 *   long long           longint
 *   unsigned long long  longint unsigned
 *   double              real
 *   const char *        string (return value only)
 *   unsigned int w[12]  input int unsigned w[12]   (fixed-size, passed as a pointer)
 *   int a[N]            output int a[N]
 *   int *x              output int x
 *
 * Example imports:
 *
 *   import "DPI-C" function int zqm_classify(input int unsigned words[12],
 *                                            input int i, input int q, output int leak);
 *   import "DPI-C" function int zqm_point(input longint unsigned cycle,
 *       input longint unsigned tdata, input int dut_status, input int dut_bank,
 *       output int status, output int llr, output int hard, output int leak,
 *       output int erasure, output int qubit, output int unsigned shot,
 *       output int bank_mask, output int ambiguous);
 *
 * PARAMETER WORDS
 *
 * A channel's parameter set is 12 words, words[4 * s + w] being word w of
 * state s, exactly as written through the parameter window.
 *
 * CYCLES
 *
 * Every cycle argument counts rising edges since reset release, the same
 * count as the timestamp field of the feedback port.
 *
 * DUMP FORMAT (zqm_dump_shot, read by dv/tests/check_llr_scipy.py)
 *
 * A text file, one shot per line, whitespace separated, keyword then values.
 * Lines starting with '#' are comments.
 *
 *   shot N ch C ns S scale X
 *     st B MU_I MU_Q L11 L21 L22 KNAT      (S times, states 0 .. S-1)
 *     iq I Q hw LLR HARD
 *
 * N is a running shot number, C the channel, S the number of used states (2
 * or 3), X the LLR scale as a real number (llr_scale / 256). Each "st" group
 * gives the bit value B of the state, its mean, the Cholesky factor of its
 * precision matrix as real numbers (L = m * 2^-(16 + shift)) and KNAT =
 * k * 2^-10. I and Q are the point, LLR and HARD the design's s8 LLR and hard
 * decision. Reals are printed with %.17g, so they read back exactly.
 */

#ifdef __cplusplus
extern "C" {
#endif

/* CONSTANTS */
#define ZQM_STATES        3
#define ZQM_WORDS         12
#define ZQM_CHANNELS      256
#define ZQM_MAXSTAR_SIZE  512
#define ZQM_BOXPLUS_SIZE  255
#define ZQM_LLR_MAX       127
#define ZQM_D_MAX         ((1 << 22) - 1)
#define ZQM_TRACE_LEN     256
#define ZQM_VERSION       0x00000100u /* VERSION register, release 1.0 */

/* record status codes */
#define ZQM_ST_NORMAL        0
#define ZQM_ST_DUPLICATE     1
#define ZQM_ST_LATE          2
#define ZQM_ST_OUT_OF_RANGE  3
#define ZQM_ST_UNMAPPED      4
#define ZQM_ST_EXTRA         5
#define ZQM_ST_OVERRUN       6

/* counter indices, register order from 0x0040 */
#define ZQM_CNT_DUPLICATE       0
#define ZQM_CNT_LATE            1
#define ZQM_CNT_OUT_OF_RANGE    2
#define ZQM_CNT_UNMAPPED        3
#define ZQM_CNT_EXTRA           4
#define ZQM_CNT_OVERRUN         5
#define ZQM_CNT_TIMEOUT         6
#define ZQM_CNT_LEAK            7
#define ZQM_CNT_RESYNC          8
#define ZQM_CNT_SKIPPED_ROUNDS  9
#define ZQM_CNT_FRAMES          10
#define ZQM_CNT_GAP_FRAMES      11
#define ZQM_CNT_DROPPED_ROUNDS  12
#define ZQM_CNT_DISCARDED       13
#define ZQM_CNT_REFUSED         14
#define ZQM_CNT_SWAPS           15
#define ZQM_COUNTERS            16

/* ---------------------------------------------------------------------------
 * UNIT FUNCTIONS (bit exact, no state)
 * ------------------------------------------------------------------------- */

/* s8 LLR of point (i, q); *leak gets the leak flag. i and q are s16 values. */
int zqm_classify(const unsigned int words[12], int i, int q, int *leak);

/* Same as zqm_classify with the intermediate values: l0..l2 the per-state
 * log-likelihoods (LSB 2^-10 nat, unused states give 0), m0 and m1 the group
 * values, d the clamped difference, hard the hard decision. */
int zqm_classify_detail(const unsigned int words[12], int i, int q, long long *l0,
                        long long *l1, long long *l2, long long *m0, long long *m1,
                        long long *d, int *hard, int *leak);

/* Likelihood steps of one state: y1 and y2 (s28, LSB 2^-16), q_half and l. */
long long zqm_likelihood(const unsigned int words[12], int state, int i, int q,
                         long long *y1, long long *y2, long long *q_half);

/* maxstar(a, b) = max(a, b) + C[|a - b| >> 4] */
long long zqm_maxstar(long long a, long long b);

/* C[i] of the max-star table (0 for i >= 512) and T[x] of the boxplus table
 * (x from 0 to 254, 0 outside) */
int zqm_maxstar_table(int index);
int zqm_boxplus_table(int x);

/* boxplus of two s8 values (LSB 1/8 nat), result in [-127, 127] */
int zqm_boxplus(int a, int b);

/* 16-bit frame entry of a check detector from cur and prev measurements,
 * and of a plain measurement (data entry) */
int zqm_detector_entry(int cur_value, int cur_erased, int cur_leak, int prev_value,
                       int prev_erased);
int zqm_measurement_entry(int value, int erased, int leak);

/* 32-bit frame header */
unsigned int zqm_frame_header(int kind, int count, int round);

/* The one beat of a gap frame: header with the first round, the last round in
 * [47:32] and the number of rounds in the range in [63:48], saturated at
 * 65535 (a negative number gives 0). */
unsigned long long zqm_gap_beat(int first, int last, long long rounds);

/* Double-precision LLR in LSB units (8 * scale * (lse bit 0 - lse bit 1)),
 * from the same parameter values read as real numbers. An empty group gives
 * +-1e300. */
double zqm_llr_double(const unsigned int words[12], int i, int q);

/* ---------------------------------------------------------------------------
 * ACCURACY
 * ------------------------------------------------------------------------- */

/* 0 when llr_hw is within one LSB of zqm_llr_double wherever that is under
 * 15 nat in magnitude, and its hard decision agrees with the sign wherever
 * the double value is more than one LSB from 0; 1 for a miss. Tallied. */
int zqm_accuracy_check(const unsigned int words[12], int i, int q, int llr_hw);

/* Prints the tally ("accuracy: N shots, M checked, K misses, worst E LSB")
 * to stdout and returns the number of misses. zqm_accuracy_reset clears it. */
int zqm_accuracy_summary(void);
void zqm_accuracy_reset(void);
double zqm_accuracy_worst(void);

/* ---------------------------------------------------------------------------
 * DUMP FOR THE SCIPY CHECK
 * ------------------------------------------------------------------------- */

/* Opens (truncates) the dump file, returns 0 on success. */
int zqm_dump_open(const char *path);

/* Appends one shot; returns 0 on success, -1 when no file is open. */
int zqm_dump_shot(int channel, const unsigned int words[12], int i, int q, int llr_hw,
                  int hard_hw);

void zqm_dump_close(void);

/* ---------------------------------------------------------------------------
 * SYNTHETIC TRACES AND MIXTURE PARAMETERS
 * ------------------------------------------------------------------------- */

/* Sets up the generator of a channel (0 to 255) with nstates (2 or 3) states
 * and covariance condition number cond (1 to 100), and writes the fitted,
 * encoded parameter set to words. With three states, state 2 is a leakage
 * state (leak_enable 1) when seed is odd. Returns 0, or -1 on bad arguments. */
int zqm_gen_channel(unsigned long long seed, int channel, int nstates, double cond,
                    unsigned int words[12]);

/* One shot of a set-up channel: a prepared state drawn uniformly from the
 * used states, its trace with ring-up, noise and T1 decay, integrated to
 * s16 I and Q. Returns 0, or -1 when the channel is not set up. */
int zqm_gen_shot(int channel, int *i, int *q, int *prepared_state);

/* Same, also returning the raw baseband trace (ZQM_TRACE_LEN samples of s16
 * I and Q, before integration). */
int zqm_gen_trace(int channel, int trace_i[256], int trace_q[256], int *i, int *q,
                  int *prepared_state);

/* Same as zqm_gen_trace with the prepared state given (want_state 0 to 2,
 * above the used states taken as the highest one); a negative want_state
 * draws it as zqm_gen_trace does. */
int zqm_gen_trace_state(int channel, int want_state, int trace_i[256], int trace_q[256], int *i,
                        int *q, int *prepared_state);

/* A point spread widely around the channel's states (up to 80 standard
 * deviations along the major axis), for stressing the classifier. */
int zqm_gen_wide_point(int channel, int *i, int *q);

/* A point near the boundary between two states (on the segment between their
 * means, plus noise of the minor axis), where the LLR is not saturated. */
int zqm_gen_boundary_point(int channel, int *i, int *q);

/* ---------------------------------------------------------------------------
 * BLOCK MODEL
 *
 * Feed it what firmware does (reset, map and static writes, parameter
 * writes, restart, swaps), every accepted point in acceptance order when its
 * feedback record appears, and every output beat in order. Every call that
 * checks returns the number of new errors; zqm_last_error gives the latest
 * message and zqm_errors the total.
 * ------------------------------------------------------------------------- */

void zqm_reset(void);

/* Channel map write; returns 0 when the block must accept it, 1 when it must
 * refuse it (index already used by another enabled channel of the role). The
 * model applies accepted writes only. */
int zqm_write_map(int channel, unsigned int word);

/* CHECK_COUNT | DATA_COUNT << 16, as in MAP_COUNTS */
unsigned int zqm_map_counts(void);

/* 1 when setting CTRL.ENABLE must be accepted with the current map */
int zqm_enable_allowed(void);

/* Static registers after accepted writes */
void zqm_set_static(unsigned int timeout, unsigned int depth, unsigned int round_start);

/* Accepted CTRL.RESTART */
void zqm_restart(void);

/* Accepted CTRL.CLEAR_COUNTERS */
void zqm_clear_counters(void);

/* Writes one word straight into a bank (no staging). */
void zqm_write_param(int bank, int channel, int state, int word, unsigned int value);

/* Accepted write through the parameter window into the shadow bank: words 0
 * to 2 are staged, word 3 writes the whole entry. */
void zqm_write_param_window(int shadow_bank, int channel, int state, int word,
                            unsigned int value);

/* Word of a bank, as a parameter window read returns it */
unsigned int zqm_read_param(int bank, int channel, int state, int word);

/* Current active bank and swap-pending flag as the model knows them */
int zqm_active_bank(void);
int zqm_swap_pending(void);

/* Swap request. zqm_swap_write must be called in the cycle the SWAP write
 * (REQUEST = 1) is accepted, before the feedback of any point accepted from
 * that cycle on is given to zqm_point. Then exactly one of the two others
 * follows: zqm_swap_requested with R_SWAP read after an OKAY response, the
 * write's acceptance cycle and its response cycle; or zqm_swap_refused after
 * SLVERR. Points in between may use either bank and are checked when the
 * outcome is known. zqm_swap_requested checks the R_swap bound rule (as
 * soon as the model has seen the points up to the response cycle). Points
 * accepted before the write may still follow, and they are held to the
 * request before it, which had completed by then. A second write that comes before
 * the points up to the first one's response drops the first bound check. */
void zqm_swap_write(unsigned long long accept_cycle);
int zqm_swap_requested(unsigned int r_swap, unsigned long long accept_cycle,
                       unsigned long long response_cycle);
int zqm_swap_refused(void);

/* A read of STATUS issued at issue_cycle answered SWAP_PENDING = pending, and
 * every point accepted up to seen_cycle has been given to zqm_point. A pending
 * answer is an error when the last accepted request must have completed before
 * issue_cycle: the swap completes in X or X + 1 and shows from the cycle after,
 * X being the first cycle after the request's effect in which the window base
 * has reached R_swap (by the timer interval and the handover cycles of the
 * specification), and a read shows the registers of its issue cycle plus 2 or
 * later. The check
 * waits until the model has seen every point accepted up to the read, so its
 * error may be returned by a later call. A refused request (zqm_swap_refused)
 * counts as a pending answer at its acceptance cycle. */
int zqm_swap_status(unsigned long long issue_cycle, int pending, unsigned long long seen_cycle);

/* Optional: the current cycle, for the timer checks of rounds closed by
 * timeout without a later point (call before zqm_beat). */
void zqm_cycle(unsigned long long cycle);

/* One accepted point, at the time its feedback record appears, in acceptance
 * order and before any zqm_beat of the same cycle.
 * In:  cycle       acceptance cycle
 *      tdata       the s_axis_iq beat
 *      dut_status  status on the feedback port
 *      dut_bank    bank on the feedback port
 * Out: status      expected status (the DUT's where the spec allows several)
 *      llr, hard, leak, erasure, qubit, shot   expected feedback fields
 *                  (for the DUT's bank when that one is allowed)
 *      bank_mask   bit b set when bank b is allowed
 *      ambiguous   1 when the spec allowed several statuses or banks
 * Returns the number of errors found (status or bank not allowed). A negative
 * dut_status or dut_bank takes the model's own first choice without a check,
 * for runs without a design. */
int zqm_point(unsigned long long cycle, unsigned long long tdata, int dut_status,
              int dut_bank, int *status, int *llr, int *hard, int *leak, int *erasure,
              int *qubit, unsigned int *shot, int *bank_mask, int *ambiguous);

/* The erasure flag of the next point's feedback record, given before
 * zqm_point. A LATE, UNMAPPED or OUT_OF_RANGE record of a round below R_swap
 * that takes its bank while the round condition holds and the swap has not
 * completed is swap-late: not classified, old bank reported. Where the specification lets a
 * record be either, the model follows this flag; without it (or with -1) the
 * model takes a classified record. */
void zqm_dut_erasure(int erasure);

/* One beat of m_axis_det (tvalid and tready high); returns new errors. A gap
 * frame's count must equal the dropped and skipped rounds the model holds for
 * its range, saturated at 65535. */
int zqm_beat(unsigned long long tdata, int tlast);

/* The next frame the model expects when nothing is dropped: returns its
 * number of beats (0 while the next round is still open or nothing is
 * waiting), and zqm_expected_beat returns its beats. For debug prints and
 * runs without a design. It changes nothing, except that a round whose timer
 * has surely expired at the cycle given to zqm_cycle (with a margin for the
 * feedback latency) is taken as closed. */
int zqm_expected_frame(void);
unsigned long long zqm_expected_beat(int index);

/* DEPTH RULE. Called in every cycle after reset release, after the feedback
 * records of the cycle and before its beat (zqm_beat), it turns on the check
 * of every round that leaves the block against the DEPTH rule of the round
 * buffer: a round emitted while the DEPTH-th round after it surely waited
 * before the emitter can have taken it, and a round dropped while the DEPTH-th
 * round after it cannot have waited by the time the gap frame naming it was
 * written, are errors. A check can wait for later points, so its error may be
 * returned by a later call or by zqm_finish.
 *
 * Rounds wait from exactly 21 cycles after their handover (specification,
 * Handover and waiting). The specification leaves open when the emitter takes
 * the oldest waiting round, so the model allows any cycle from the one in
 * which the 128-beat output can take the frame's first beat to EMIT_LATENCY
 * cycles after the output surely has room for the whole frame (and a gap
 * frame before it) and the emitter is free. A dropped round is dropped by 11
 * cycles before its gap frame's transfer.
 *   cycle       the current cycle
 *   tvalid      m_axis_det tvalid in this cycle
 *   seen        every point accepted up to this cycle has been given to zqm_point
 * Without these calls (runs without a design) drops are not checked. */
void zqm_out_cycle(unsigned long long cycle, int tvalid, unsigned long long seen);

/* Rounds checked against the DEPTH rule since reset: emitted and dropped,
 * the drops allowed by the queue-full rule alone, and the smallest margin,
 * in cycles, by which an emitted and a dropped round passed (-1 for none). */
void zqm_depth_summary(long long *emitted, long long *dropped, long long *permitted,
                       long long *emitted_slack, long long *dropped_slack);

/* Emitted rounds checked against the queue-full rule since reset, and the
 * smallest margin, in cycles, by which one passed where the queue could fill
 * before its take (-1 for none). A round is an error when the 31st entry of
 * the queue counted from it (waiting rounds and skipped ranges, each from 21
 * cycles after its handover or report) surely entered before the emitter can
 * have taken it. A drop that the DEPTH rule does not explain is allowed when
 * 31 entries can have been queued by its latest cycle. */
void zqm_queue_summary(long long *checked, long long *slack);

/* End of test, after the block has drained and every queued frame has left:
 * checks that every round was emitted once, as a frame or in a gap frame,
 * and that no check is left open. Returns the total number of errors. */
int zqm_finish(void);

/* Counters, compared at a quiescent point: the block drained and every
 * frame given to zqm_beat. zqm_expected_counter returns the value (modulo
 * 2^32) where the model knows it exactly, else -1; zqm_counter_check accepts
 * any value within the model's bounds (0 ok, 1 miss, counted as an error).
 *   exact: DUPLICATE, LATE, OUT_OF_RANGE, UNMAPPED, EXTRA (statuses as
 *          followed), OVERRUN (0), LEAK, RESYNC, FRAMES, GAP_FRAMES, SWAPS
 *   exact unless a resynchronisation met closed rounds whose handover was
 *          not yet certain: TIMEOUT, SKIPPED_ROUNDS, DROPPED_ROUNDS
 *   bounds only: DISCARDED (records of abandoned rounds still in the lane)
 *   not modelled: REFUSED (any value passes) */
long long zqm_expected_counter(int index);
int zqm_counter_check(int index, unsigned int value);

/* Counter timing (specification, Counter clear and Counter timing): the
 * events of counter `index` whose cycle e plus the counter's delay D lies in
 * [from, to], as the model has seen them since zqm_reset. A read accepted in
 * cycle R after a clear accepted in cycle A counts exactly the events with
 * A + 5 <= e + D <= R (from 0 without a clear since reset). Returns the
 * increments that surely lie in the range, and in *hi those that may: where
 * no port shows e (the handover of a round its timer closed, the entry of a
 * frame into the output, a drop, a swap's completion) the model keeps the
 * cycles e lies between, and a round that a resynchronisation may have
 * abandoned may count or not. CNT_REFUSED is not modelled (0), nor OVERRUN. */
long long zqm_counter_events(int index, unsigned long long from, unsigned long long to,
                             long long *hi);

/* Errors found so far, and the latest message ("" when none) */
int zqm_errors(void);
const char *zqm_last_error(void);

/* 1 to print every error to stderr as it is found (default 1) */
void zqm_set_verbose(int verbose);

#ifdef __cplusplus
}
#endif

#endif
