#ifndef ZQ_MODEL_STATS_H
#define ZQ_MODEL_STATS_H

/*
 * Reference model of the calibration statistics: moments, histogram, capture
 * buffer, freeze, clears and their registers. Same DPI-C conventions as
 * zq_model.h. Every cycle argument counts rising edges since reset release.
 *
 * The model is fed every feedback record in order (zqs_record), the first
 * b_valid cycle of every statistics register write (zqs_write) and every
 * statistics register read (zqs_read), and zqs_tick once per cycle. A write
 * applies to the records whose feedback cycle is later than its b_valid
 * cycle, so a record of that same cycle may come before or after the write.
 *
 * A written clear skips exactly the records of feedback cycles B + 1 to B + E,
 * where B is its b_valid cycle and E its length (768 cycles for the moments,
 * 4,096 for the histogram). The clears that reset starts end within a few
 * cycles of E after the release, so labelled records near that end are held
 * as ambiguous. A STATUS read that no longer shows the clear bounds its end,
 * and the bulk checks (zqs_check_moments, zqs_check_hist) settle the rest from
 * the totals read from the block: the records a clear skipped are always the
 * oldest of them.
 */

#ifdef __cplusplus
extern "C" {
#endif

#define ZQS_CHANNELS      256
#define ZQS_STATES        3
#define ZQS_FIELDS        6
#define ZQS_MOMENT_WORDS  (ZQS_CHANNELS * ZQS_STATES * 2 * ZQS_FIELDS)
#define ZQS_BINS          4096
#define ZQS_CAPTURE_DEPTH 1024

/* register addresses */
#define ZQS_REG_CNT_OVERFLOW   0x0080
#define ZQS_REG_CNT_SKIPPED    0x0084
#define ZQS_REG_STATS_CTRL     0x0100
#define ZQS_REG_STATS_STATUS   0x0104
#define ZQS_REG_HIST_SELECT    0x0108
#define ZQS_REG_HIST_OFFSET    0x010C
#define ZQS_REG_HIST_SHIFT     0x0110
#define ZQS_REG_CAPTURE_CTRL   0x0114
#define ZQS_REG_CAPTURE_STATUS 0x0118
#define ZQS_REG_MOMENT_SELECT  0x0120
#define ZQS_REG_MOMENT_BASE    0x0140
#define ZQS_REG_HIST_BASE      0x8000
#define ZQS_REG_CAPTURE_BASE   0xC000

/* Channels of the build (256 in the IQ build, the default; 32 in the ADC
 * build), which set the length of a moment clear. Moments of higher channels
 * stay 0. */
void zqs_set_channels(int channels);

/* Reset release: both clears start, settings and counters return to 0. */
void zqs_reset(void);

/* Every record of fb_o, in order, at its feedback cycle. i, q and prepared
 * come from the point, the rest from the record. */
void zqs_record(unsigned long long fb_cycle, int channel, int i, int q, int prepared, int status,
                int round, int llr, int hard, int leak, int erasure, int bank,
                unsigned long long timestamp);

/* Called every cycle: every record with a feedback cycle before now has been
 * given. Runs the checks that were waiting for those records. Returns new
 * errors. */
int zqs_tick(unsigned long long now);

/* A write to the statistics registers at the cycle its b_valid first rose,
 * with the response seen then. Returns the number of errors (a response the
 * specification does not allow). *counted is 1 when a refusal is one that
 * CNT_REFUSED counts. */
int zqs_write(unsigned long long b_cycle, int addr, unsigned int data, int strb, int dut_resp,
              int *counted);

/* A read of the statistics registers issued at issue_cycle and answered at
 * r_cycle. The response is checked, and the data of the control and status
 * registers; bins and snapshot words are checked in bulk. Some checks wait for
 * the records of a few cycles after r_cycle (zqs_tick). *counted is 1 for a
 * refusal that CNT_REFUSED counts. Returns new errors. */
int zqs_read(unsigned long long issue_cycle, unsigned long long r_cycle, int addr,
             unsigned int data, int dut_resp, int *counted);

/* Accepted CTRL.CLEAR_COUNTERS, with its acceptance and response cycles. */
void zqs_clear_counters(unsigned long long accept_cycle, unsigned long long response_cycle);

/* Bulk checks while frozen: the snapshot words of every channel and state,
 * words[(3 * c + s) * 12 + k] read as MOMENT[k] after selecting (c, s), and
 * the 4,096 bins. Ambiguous records are settled first. Returns new errors. */
int zqs_check_moments(const unsigned int words[9216]);
int zqs_check_hist(const unsigned int bins[4096]);

/* Expected snapshot word k of (c, s) and bin value, valid once settled */
unsigned int zqs_moment_word(int channel, int state, int k);
unsigned int zqs_bin(int bin);

/* CNT_STAT_OVERFLOW (0) or CNT_STAT_SKIPPED (1) read at a quiet point.
 * Returns 1 when the value is outside the model's bounds. */
int zqs_counter_check(int index, unsigned int value);
long long zqs_counter_lo(int index);
long long zqs_counter_hi(int index);

/* Current state as the model knows it */
int zqs_frozen(void);
int zqs_capture_count(void);
int zqs_capture_running(void);
unsigned int zqs_capture_word(int n, int w);
long long zqs_labelled(void);      /* labelled records seen since reset */
long long zqs_hist_taken(void);    /* records the histogram took, sure ones only */
int zqs_ambiguous(void);           /* records still held as ambiguous */
long long zqs_settled(void);       /* records held as ambiguous and settled since */
int zqs_pending_checks(void);      /* reads still waiting for records */

/* Errors found so far, and the latest message */
int zqs_errors(void);
const char *zqs_last_error(void);

#ifdef __cplusplus
}
#endif

#endif
