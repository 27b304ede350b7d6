#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "zq_model_stats.h"

/* ALLOWANCES */
#define MOMENT_CLEAR_CYCLES (moment_channels * ZQS_STATES)
#define HIST_CLEAR_CYCLES   ZQS_BINS
#define RESET_EARLY         4    /* reset clears: end before E cycles after release */
#define RESET_LATE          17   /* and after it, behind the reset synchronizer */
#define READ_SLACK          16   /* register sample against the feedback cycle */
#define COUNTER_SLACK       16   /* counter clear against the feedback cycle */
#define EVENT_MAX           64
#define PENDING_MAX         8192
#define CHECK_MAX           4096
#define RING_MAX            1024
#define REPORT_MAX          12

/* channels of the moment memory, which sets the length of its clear */
static int moment_channels = ZQS_CHANNELS;

void zqs_set_channels(int channels)
{
    if (channels >= 1 && channels <= ZQS_CHANNELS)
        moment_channels = channels;
}

#define ST_UNMAPPED 4
#define ST_OVERRUN  6
#define RESP_OKAY   0
#define RESP_SLVERR 2

#define U48_MAX ((int64_t)0xFFFFFFFFFFFFLL)
#define S48_MAX ((int64_t)0x7FFFFFFFFFFFLL)
#define S48_MIN (-(int64_t)0x800000000000LL)

enum { EV_STATS_CTRL, EV_CAPTURE_CTRL };
enum { CHECK_CAPTURE_STATUS, CHECK_CAPTURE_READ };
enum { NOT_CLEARING, CLEARING, MAYBE_CLEARING };
enum { CNT_OVERFLOW, CNT_SKIPPED };

typedef struct {
    int active;
    long long start;         /* records after this cycle are cleared */
    long long end_lo;        /* earliest feedback cycle the clear may end at */
    long long end_hi;        /* it has ended by this one */
    long long done_read;     /* handshake of a STATUS read showing it done */
} clear_t;

typedef struct {
    long long cycle;
    int channel;
    int state;
    int i;
    int q;
    int bin;
} pending_t;

typedef struct {
    long long lo;
    long long hi;
    long long window_lo;     /* cycles of the last counter clear, with slack */
    long long window_hi;
    long long ring[RING_MAX];
    int ring_head;
    int ring_count;
} counter_t;

typedef struct {
    long long cycle;
    int type;
    unsigned int data;
} event_t;

typedef struct {
    int type;
    long long lo;
    long long hi;
    int epoch;
    int addr;
    unsigned int data;
    int resp;
} check_t;

static struct {
    int ready;

    /* settings */
    int frozen;
    int hist_channel;
    int hist_state;
    int offset_i;
    int offset_q;
    int shift_i;
    int shift_q;
    int moment_channel;
    int moment_state;
    unsigned int capture_ctrl;

    /* contents */
    int64_t moment[ZQS_CHANNELS][ZQS_STATES][ZQS_FIELDS];
    uint32_t bin[ZQS_BINS];
    clear_t moment_clear;
    clear_t hist_clear;
    pending_t moment_pending[PENDING_MAX];
    int moment_pending_count;
    pending_t hist_pending[PENDING_MAX];
    int hist_pending_count;
    counter_t counter[2];
    long long labelled;
    long long hist_taken;
    long long settled;       /* records held as ambiguous, then settled */

    /* capture */
    int capture_armed;
    int capture_running;
    int capture_filter;
    int capture_channel;
    int capture_count;
    int capture_epoch;
    long long capture_arm_cycle;
    long long capture_cycle[ZQS_CAPTURE_DEPTH];
    unsigned int capture_word[ZQS_CAPTURE_DEPTH][4];

    /* writes not yet applied, reads not yet checked */
    event_t events[EVENT_MAX];
    int event_count;
    check_t checks[CHECK_MAX];
    int check_count;
    long long last_record;

    int errors;
    char message[512];
} s;

/* ERRORS */
static int error(const char *fmt, ...)
{
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(s.message, sizeof(s.message), fmt, ap);
    va_end(ap);
    s.errors++;
    if (s.errors <= 200)
        fprintf(stderr, "zqs error: %s\n", s.message);
    return 1;
}

int zqs_errors(void)
{
    return s.errors;
}

const char *zqs_last_error(void)
{
    return s.message;
}

/* COUNTERS */
static void counter_reset(counter_t *c)
{
    memset(c, 0, sizeof(*c));
    c->window_lo = -1;
    c->window_hi = -2;
}

static void counter_note(counter_t *c, long long cycle)
{
    c->ring[c->ring_head] = cycle;
    c->ring_head = (c->ring_head + 1) % RING_MAX;
    if (c->ring_count < RING_MAX)
        c->ring_count++;
}

static void counter_inc(counter_t *c, long long cycle)
{
    counter_note(c, cycle);
    if (cycle > c->window_hi)
        c->lo++;
    c->hi++;
}

static void counter_maybe(counter_t *c, long long cycle)
{
    counter_note(c, cycle);
    c->hi++;
}

/* An increment that was only possible turned out to be made or not. */
static void counter_settle(counter_t *c, long long cycle, int made)
{
    if (made && cycle > c->window_hi)
        c->lo++;
    if (!made && cycle >= c->window_lo)
        c->hi--;
}

void zqs_clear_counters(unsigned long long accept_cycle, unsigned long long response_cycle)
{
    for (int k = 0; k < 2; k++) {
        counter_t *c = &s.counter[k];
        c->window_lo = (long long)accept_cycle - COUNTER_SLACK;
        c->window_hi = (long long)response_cycle + COUNTER_SLACK;
        c->lo = 0;
        c->hi = 0;
        for (int n = 0; n < c->ring_count; n++)
            if (c->ring[n] >= c->window_lo)
                c->hi++;
    }
}

long long zqs_counter_lo(int index)
{
    return (index == 0 || index == 1) ? s.counter[index].lo : -1;
}

long long zqs_counter_hi(int index)
{
    return (index == 0 || index == 1) ? s.counter[index].hi : -1;
}

int zqs_counter_check(int index, unsigned int value)
{
    const char *name = index == CNT_OVERFLOW ? "CNT_STAT_OVERFLOW" : "CNT_STAT_SKIPPED";
    if (index != 0 && index != 1)
        return error("no statistics counter %d", index);
    if ((long long)value < s.counter[index].lo || (long long)value > s.counter[index].hi)
        return error("%s is %u, model %lld to %lld", name, value, s.counter[index].lo,
                     s.counter[index].hi);
    return 0;
}

/* CLEARS */
/* A written clear skips exactly the records of feedback cycles start + 1 to
 * start + cycles. */
static void clear_start(clear_t *c, long long start, int cycles, int early, int late)
{
    c->active = 1;
    c->start = start;
    c->end_lo = start + 1 + cycles - early;
    c->end_hi = start + 1 + cycles + late;
    c->done_read = INT64_MAX;
}

static int clear_at(const clear_t *c, long long cycle)
{
    if (!c->active || cycle <= c->start || cycle >= c->end_hi)
        return NOT_CLEARING;
    return cycle < c->end_lo ? CLEARING : MAYBE_CLEARING;
}

/* Whether the clear runs when the block decides on an access issued at
 * issue and answered at answer. */
static int clear_seen(const clear_t *c, long long issue, long long answer)
{
    if (!c->active || issue > c->done_read || issue > c->end_hi + READ_SLACK)
        return NOT_CLEARING;
    if (answer + READ_SLACK < c->end_lo)
        return CLEARING;
    return MAYBE_CLEARING;
}

/* MOMENTS AND HISTOGRAM */
static int add_saturated(int64_t *field, int64_t delta, int64_t lo, int64_t hi)
{
    int64_t value = *field + delta;
    if (value > hi) {
        *field = hi;
        return 1;
    }
    if (value < lo) {
        *field = lo;
        return 1;
    }
    *field = value;
    return 0;
}

static int moment_update(int channel, int state, int i, int q)
{
    int64_t *f = s.moment[channel][state];
    int over = 0;
    over |= add_saturated(&f[0], 1, 0, U48_MAX);
    over |= add_saturated(&f[1], i, S48_MIN, S48_MAX);
    over |= add_saturated(&f[2], q, S48_MIN, S48_MAX);
    over |= add_saturated(&f[3], (int64_t)i * i, 0, U48_MAX);
    over |= add_saturated(&f[4], (int64_t)q * q, 0, U48_MAX);
    over |= add_saturated(&f[5], (int64_t)i * q, S48_MIN, S48_MAX);
    return over;
}

static int hist_coord(int value, int offset, int shift)
{
    int d = value - offset;   /* s17 */
    int c = d >> shift;       /* arithmetic on every gcc target */
    return c < 0 ? 0 : (c > 63 ? 63 : c);
}

static int hist_update(int bin)
{
    if (s.bin[bin] == UINT32_MAX)
        return 1;
    s.bin[bin]++;
    return 0;
}

static void overflow_if(int over, long long cycle)
{
    if (over)
        counter_inc(&s.counter[CNT_OVERFLOW], cycle);
}

/* The oldest `skipped` held records were skipped by the clear, the rest taken. */
static void settle_moments(int skipped)
{
    pending_t *p = s.moment_pending;
    int n = s.moment_pending_count;
    for (int k = 0; k < n; k++) {
        counter_settle(&s.counter[CNT_SKIPPED], p[k].cycle, k < skipped);
        if (k >= skipped)
            overflow_if(moment_update(p[k].channel, p[k].state, p[k].i, p[k].q), p[k].cycle);
    }
    if (skipped > 0 && p[skipped - 1].cycle + 1 > s.moment_clear.end_lo)
        s.moment_clear.end_lo = p[skipped - 1].cycle + 1;
    if (skipped < n && p[skipped].cycle < s.moment_clear.end_hi)
        s.moment_clear.end_hi = p[skipped].cycle;
    s.settled += n;
    s.moment_pending_count = 0;
}

static void settle_hist(int skipped)
{
    pending_t *p = s.hist_pending;
    int n = s.hist_pending_count;
    for (int k = skipped; k < n; k++) {
        overflow_if(hist_update(p[k].bin), p[k].cycle);
        s.hist_taken++;
    }
    if (skipped > 0 && p[skipped - 1].cycle + 1 > s.hist_clear.end_lo)
        s.hist_clear.end_lo = p[skipped - 1].cycle + 1;
    if (skipped < n && p[skipped].cycle < s.hist_clear.end_hi)
        s.hist_clear.end_hi = p[skipped].cycle;
    s.settled += n;
    s.hist_pending_count = 0;
}

/* Held records at or after a clear's known end were taken. */
static void settle_after(clear_t *c, pending_t *p, int *count, int hist)
{
    int first = *count;
    while (first > 0 && p[first - 1].cycle >= c->end_hi)
        first--;
    s.settled += *count - first;
    for (int k = first; k < *count; k++) {
        if (hist) {
            overflow_if(hist_update(p[k].bin), p[k].cycle);
            s.hist_taken++;
        } else {
            counter_settle(&s.counter[CNT_SKIPPED], p[k].cycle, 0);
            overflow_if(moment_update(p[k].channel, p[k].state, p[k].i, p[k].q), p[k].cycle);
        }
    }
    *count = first;
}

/* A clear starting while records of the last one are still held: they are
 * cleared now whatever happened to them, and their skips stay open. */
static void drop_pending(void)
{
    s.moment_pending_count = 0;
}

/* CAPTURE */
static int capture_count_at(long long cycle)
{
    int n = 0;
    while (n < s.capture_count && s.capture_cycle[n] <= cycle)
        n++;
    return n;
}

static int capture_running_at(long long cycle)
{
    return s.capture_armed && capture_count_at(cycle) < ZQS_CAPTURE_DEPTH;
}

static int run_check(const check_t *c)
{
    long long lo = c->lo;
    int errors = 0;
    if (c->epoch != s.capture_epoch)
        return error("capture read at 0x%04x checked after a new arm", c->addr);
    if (s.capture_armed && lo <= s.capture_arm_cycle)
        lo = s.capture_arm_cycle + 1;

    if (c->type == CHECK_CAPTURE_STATUS) {
        int count = (int)(c->data & 0x7ff);
        int running = (int)((c->data >> 16) & 1);
        int lo_count = capture_count_at(lo);
        int hi_count = capture_count_at(c->hi);
        if (c->data & ~0x107ffu)
            errors += error("CAPTURE_STATUS 0x%08x: reserved bits set", c->data);
        if (count < lo_count || count > hi_count)
            errors += error("CAPTURE_STATUS shows %d records, model %d to %d", count, lo_count,
                            hi_count);
        if (running != (s.capture_armed && count < ZQS_CAPTURE_DEPTH))
            errors += error("CAPTURE_STATUS shows %d records with RUNNING %d (armed %d)", count,
                            running, s.capture_armed);
        return errors;
    }

    {
        int n = ((c->addr - ZQS_REG_CAPTURE_BASE) >> 4) & 0x3ff;
        int w = (c->addr >> 2) & 3;
        int run_lo = capture_running_at(lo);
        int run_hi = capture_running_at(c->hi);
        if (run_hi && c->resp != RESP_SLVERR)
            errors += error("CAPTURE[%d] word %d answered %d while the capture runs", n, w,
                            c->resp);
        else if (!run_lo && c->resp != RESP_OKAY)
            errors += error("CAPTURE[%d] word %d answered %d with no capture running", n, w,
                            c->resp);
        if (c->resp == RESP_SLVERR && c->data != 0)
            errors += error("refused CAPTURE[%d] word %d reads 0x%08x", n, w, c->data);
        if (c->resp == RESP_OKAY && n < capture_count_at(c->hi) &&
            c->data != s.capture_word[n][w])
            errors += error("CAPTURE[%d] word %d is 0x%08x, model 0x%08x", n, w, c->data,
                            s.capture_word[n][w]);
    }
    return errors;
}

/* Runs the waiting reads whose records have all been seen, or all of them. */
static int run_checks(long long seen, int all)
{
    int errors = 0;
    int kept = 0;
    for (int k = 0; k < s.check_count; k++) {
        if (all || s.checks[k].hi < seen)
            errors += run_check(&s.checks[k]);
        else
            s.checks[kept++] = s.checks[k];
    }
    s.check_count = kept;
    return errors;
}

/* WRITES */
static void apply_event(const event_t *e)
{
    if (e->type == EV_STATS_CTRL) {
        s.frozen = (int)(e->data & 1);
        if (e->data & 2) {
            drop_pending();
            clear_start(&s.moment_clear, e->cycle, MOMENT_CLEAR_CYCLES, 0, 0);
            memset(s.moment, 0, sizeof(s.moment));
        }
        if (e->data & 4) {
            s.hist_pending_count = 0;
            clear_start(&s.hist_clear, e->cycle, HIST_CLEAR_CYCLES, 0, 0);
            memset(s.bin, 0, sizeof(s.bin));
        }
    } else {
        s.capture_filter = (int)((e->data >> 1) & 1);
        s.capture_channel = (int)((e->data >> 8) & 0xff);
        if (e->data & 1) {
            /* reads of the old capture see only its records, all given by now */
            run_checks(0, 1);
            s.capture_armed = 1;
            s.capture_running = 1;
            s.capture_count = 0;
            s.capture_epoch++;
            s.capture_arm_cycle = e->cycle;
        }
    }
}

static void apply_events_before(long long cycle)
{
    int n = 0;
    while (n < s.event_count && s.events[n].cycle < cycle)
        apply_event(&s.events[n++]);
    if (n > 0) {
        memmove(s.events, s.events + n, (size_t)(s.event_count - n) * sizeof(event_t));
        s.event_count -= n;
    }
}

static void post_event(long long cycle, int type, unsigned int data)
{
    if (s.event_count == EVENT_MAX) {
        error("statistics writes queued beyond %d", EVENT_MAX);
        return;
    }
    s.events[s.event_count].cycle = cycle;
    s.events[s.event_count].type = type;
    s.events[s.event_count].data = data;
    s.event_count++;
}

/* RESET */
void zqs_reset(void)
{
    int errors = s.errors;
    char message[sizeof(s.message)];
    memcpy(message, s.message, sizeof(message));
    memset(&s, 0, sizeof(s));
    s.errors = errors;
    memcpy(s.message, message, sizeof(message));
    s.ready = 1;
    counter_reset(&s.counter[0]);
    counter_reset(&s.counter[1]);
    clear_start(&s.moment_clear, -1, MOMENT_CLEAR_CYCLES, RESET_EARLY, RESET_LATE);
    clear_start(&s.hist_clear, -1, HIST_CLEAR_CYCLES, RESET_EARLY, RESET_LATE);
    s.last_record = -1;
}

static void ensure_ready(void)
{
    if (!s.ready)
        zqs_reset();
}

/* RECORDS */
void zqs_record(unsigned long long fb_cycle, int channel, int i, int q, int prepared, int status,
                int round, int llr, int hard, int leak, int erasure, int bank,
                unsigned long long timestamp)
{
    long long cycle = (long long)fb_cycle;
    /* a swap-late record carries the erasure flag, whatever its status */
    int labelled = status != ST_UNMAPPED && status != ST_OVERRUN && !erasure && prepared >= 0 &&
                   prepared <= 2;
    ensure_ready();
    apply_events_before(cycle);
    if (cycle < s.last_record)
        error("record at cycle %lld after one at %lld", cycle, s.last_record);
    s.last_record = cycle;
    channel &= 0xff;

    if (labelled) {
        int over = 0;
        int state;
        s.labelled++;

        /* moments */
        state = s.frozen ? CLEARING : clear_at(&s.moment_clear, cycle);
        if (state == CLEARING) {
            counter_inc(&s.counter[CNT_SKIPPED], cycle);
        } else if (state == MAYBE_CLEARING) {
            pending_t *p = &s.moment_pending[s.moment_pending_count];
            if (s.moment_pending_count == PENDING_MAX) {
                error("too many records held in a moments clear");
            } else {
                p->cycle = cycle;
                p->channel = channel;
                p->state = prepared;
                p->i = i;
                p->q = q;
                s.moment_pending_count++;
                counter_maybe(&s.counter[CNT_SKIPPED], cycle);
            }
        } else {
            over |= moment_update(channel, prepared, i, q);
        }

        /* histogram */
        if (!s.frozen && channel == s.hist_channel &&
            (s.hist_state == 3 || s.hist_state == prepared)) {
            int bin = 64 * hist_coord(q, s.offset_q, s.shift_q) + hist_coord(i, s.offset_i, s.shift_i);
            state = clear_at(&s.hist_clear, cycle);
            if (state == MAYBE_CLEARING) {
                if (s.hist_pending_count == PENDING_MAX) {
                    error("too many records held in a histogram clear");
                } else {
                    s.hist_pending[s.hist_pending_count].cycle = cycle;
                    s.hist_pending[s.hist_pending_count].bin = bin;
                    s.hist_pending_count++;
                }
            } else if (state == NOT_CLEARING) {
                over |= hist_update(bin);
                s.hist_taken++;
            }
        }
        overflow_if(over, cycle);
    }

    /* capture */
    if (s.capture_running && (!s.capture_filter || channel == s.capture_channel)) {
        unsigned int *w = s.capture_word[s.capture_count];
        w[0] = ((unsigned)i & 0xffffu) | (((unsigned)q & 0xffffu) << 16);
        w[1] = (unsigned)channel | (((unsigned)round & 0xffffu) << 8) |
               (((unsigned)prepared & 3u) << 24) | (((unsigned)status & 7u) << 26) |
               (((unsigned)hard & 1u) << 29) | (((unsigned)leak & 1u) << 30) |
               (((unsigned)erasure & 1u) << 31);
        w[2] = ((unsigned)llr & 0xffu) | (((unsigned)bank & 1u) << 8);
        w[3] = (unsigned)(timestamp & 0xffffffffu);
        s.capture_cycle[s.capture_count] = cycle;
        s.capture_count++;
        if (s.capture_count == ZQS_CAPTURE_DEPTH)
            s.capture_running = 0;
    }
}

int zqs_tick(unsigned long long now)
{
    int before = s.errors;
    ensure_ready();
    apply_events_before((long long)now);
    run_checks((long long)now, 0);
    return s.errors - before;
}

/* REGISTER WRITES */
static int writable(int addr)
{
    return addr == ZQS_REG_STATS_CTRL || addr == ZQS_REG_HIST_SELECT ||
           addr == ZQS_REG_HIST_OFFSET || addr == ZQS_REG_HIST_SHIFT ||
           addr == ZQS_REG_CAPTURE_CTRL || addr == ZQS_REG_MOMENT_SELECT;
}

/* Checks a response against the outcomes allowed (refusal sure, possible or
 * excluded); returns 1 when the block refused. */
static int decide(int dut_resp, int refuse, const char *what, int *errors)
{
    if (refuse == CLEARING && dut_resp != RESP_SLVERR)
        *errors += error("%s answered %d, must be refused", what, dut_resp);
    else if (refuse == NOT_CLEARING && dut_resp != RESP_OKAY)
        *errors += error("%s answered %d, must be accepted", what, dut_resp);
    if (refuse == MAYBE_CLEARING)
        return dut_resp == RESP_SLVERR;
    return refuse == CLEARING;
}

static int either(int a, int b)
{
    if (a == CLEARING || b == CLEARING)
        return CLEARING;
    if (a == MAYBE_CLEARING || b == MAYBE_CLEARING)
        return MAYBE_CLEARING;
    return NOT_CLEARING;
}

int zqs_write(unsigned long long b_cycle, int addr, unsigned int data, int strb, int dut_resp,
              int *counted)
{
    long long cycle = (long long)b_cycle;
    int errors = 0;
    char what[96];
    ensure_ready();
    apply_events_before(cycle);
    *counted = 0;
    snprintf(what, sizeof(what), "write 0x%04x <= 0x%08x", addr, data);

    /* checked first, not counted */
    if (strb != 0xf || !writable(addr) ||
        (addr == ZQS_REG_MOMENT_SELECT &&
         (((data >> 8) & 3) == 3 || (int)(data & 0xff) >= moment_channels))) {
        decide(dut_resp, CLEARING, what, &errors);
        return errors;
    }

    switch (addr) {
    case ZQS_REG_STATS_CTRL: {
        int refuse = NOT_CLEARING;
        if (data & 2)
            refuse = clear_seen(&s.moment_clear, cycle, cycle);
        if (data & 4)
            refuse = either(refuse, clear_seen(&s.hist_clear, cycle, cycle));
        if (decide(dut_resp, refuse, what, &errors)) {
            *counted = 1;
        } else {
            /* a clear accepted beside an older one ends that one */
            if ((data & 2) && s.moment_clear.end_hi > cycle + 1)
                s.moment_clear.end_hi = cycle + 1;
            if ((data & 4) && s.hist_clear.end_hi > cycle + 1)
                s.hist_clear.end_hi = cycle + 1;
            post_event(cycle, EV_STATS_CTRL, data & 7u);
        }
        break;
    }
    case ZQS_REG_CAPTURE_CTRL:
        decide(dut_resp, NOT_CLEARING, what, &errors);
        s.capture_ctrl = data & 0xff02u;
        post_event(cycle, EV_CAPTURE_CTRL, data & 0xff03u);
        break;
    case ZQS_REG_MOMENT_SELECT: {
        int refuse = s.frozen ? clear_seen(&s.moment_clear, cycle, cycle) : CLEARING;
        if (decide(dut_resp, refuse, what, &errors)) {
            *counted = 1;
        } else {
            s.moment_channel = (int)(data & 0xff);
            s.moment_state = (int)((data >> 8) & 3);
        }
        break;
    }
    default:
        if (decide(dut_resp, s.frozen ? NOT_CLEARING : CLEARING, what, &errors)) {
            *counted = 1;
        } else if (addr == ZQS_REG_HIST_SELECT) {
            s.hist_channel = (int)(data & 0xff);
            s.hist_state = (int)((data >> 8) & 3);
        } else if (addr == ZQS_REG_HIST_OFFSET) {
            s.offset_i = (int)(int16_t)(data & 0xffff);
            s.offset_q = (int)(int16_t)(data >> 16);
        } else {
            s.shift_i = (int)(data & 0xf);
            s.shift_q = (int)((data >> 8) & 0xf);
        }
        break;
    }
    return errors;
}

/* REGISTER READS */
static int expect_word(const char *name, unsigned int data, unsigned int expected)
{
    if (data != expected)
        return error("%s reads 0x%08x, model 0x%08x", name, data, expected);
    return 0;
}

/* A STATUS read that no longer shows a clear bounds its end. */
static int status_clear(clear_t *c, pending_t *p, int *count, int hist, int shown,
                        long long issue, long long answer, const char *name)
{
    if (!shown) {
        if (c->active && answer + 1 < c->end_lo)
            return error("STATS_STATUS shows the %s clear done at cycle %lld, before %lld", name,
                         answer, c->end_lo);
        if (c->active) {
            if (answer + 1 < c->end_hi)
                c->end_hi = answer + 1;
            if (answer < c->done_read)
                c->done_read = answer;
            settle_after(c, p, count, hist);
        }
        return 0;
    }
    if (!c->active || issue > c->done_read || issue > c->end_hi + READ_SLACK)
        return error("STATS_STATUS shows the %s clear running at cycle %lld, after its end", name,
                     issue);
    if (issue - READ_SLACK > c->end_lo)
        c->end_lo = issue - READ_SLACK;
    return 0;
}

int zqs_read(unsigned long long issue_cycle, unsigned long long r_cycle, int addr,
             unsigned int data, int dut_resp, int *counted)
{
    long long issue = (long long)issue_cycle;
    long long answer = (long long)r_cycle;
    int errors = 0;
    int refused;
    char what[64];
    ensure_ready();
    apply_events_before(answer);
    snprintf(what, sizeof(what), "read 0x%04x", addr);
    *counted = 0;

    if (addr & 3) {
        decide(dut_resp, CLEARING, what, &errors);
        if (data != 0)
            errors += error("unlisted %s returns 0x%08x", what, data);
        return errors;
    }

    if (addr >= ZQS_REG_CAPTURE_BASE) {
        check_t *c = &s.checks[s.check_count];
        if (s.check_count == CHECK_MAX)
            return error("too many capture reads waiting");
        c->type = CHECK_CAPTURE_READ;
        c->lo = issue - READ_SLACK;
        c->hi = answer + READ_SLACK;
        c->epoch = s.capture_epoch;
        c->addr = addr;
        c->data = data;
        c->resp = dut_resp;
        s.check_count++;
        *counted = dut_resp == RESP_SLVERR;
        return 0;
    }

    if (addr >= ZQS_REG_HIST_BASE) {
        int refuse = s.frozen ? clear_seen(&s.hist_clear, issue, answer) : CLEARING;
        refused = decide(dut_resp, refuse, what, &errors);
        *counted = refused;
        if (refused && data != 0)
            errors += error("refused %s returns 0x%08x", what, data);
        return errors;
    }

    /* the snapshot is loaded only while frozen, so its words are always readable */
    if (addr >= ZQS_REG_MOMENT_BASE && addr < ZQS_REG_MOMENT_BASE + 48) {
        decide(dut_resp, NOT_CLEARING, what, &errors);
        return errors;
    }

    switch (addr) {
    case ZQS_REG_CNT_OVERFLOW:
    case ZQS_REG_CNT_SKIPPED:
        decide(dut_resp, NOT_CLEARING, what, &errors);
        break;
    case ZQS_REG_STATS_CTRL:
        decide(dut_resp, NOT_CLEARING, what, &errors);
        errors += expect_word("STATS_CTRL", data, (unsigned)s.frozen);
        break;
    case ZQS_REG_STATS_STATUS:
        decide(dut_resp, NOT_CLEARING, what, &errors);
        if (data & ~7u)
            errors += error("STATS_STATUS 0x%08x: reserved bits set", data);
        if (((data >> 2) & 1) != (unsigned)s.frozen)
            errors += error("STATS_STATUS shows FROZEN %u, model %d", (data >> 2) & 1, s.frozen);
        errors += status_clear(&s.moment_clear, s.moment_pending, &s.moment_pending_count, 0,
                               (int)(data & 1), issue, answer, "moments");
        errors += status_clear(&s.hist_clear, s.hist_pending, &s.hist_pending_count, 1,
                               (int)((data >> 1) & 1), issue, answer, "histogram");
        break;
    case ZQS_REG_HIST_SELECT:
        decide(dut_resp, NOT_CLEARING, what, &errors);
        errors += expect_word("HIST_SELECT", data,
                              (unsigned)s.hist_channel | ((unsigned)s.hist_state << 8));
        break;
    case ZQS_REG_HIST_OFFSET:
        decide(dut_resp, NOT_CLEARING, what, &errors);
        errors += expect_word("HIST_OFFSET", data,
                              ((unsigned)s.offset_i & 0xffffu) | ((unsigned)s.offset_q << 16));
        break;
    case ZQS_REG_HIST_SHIFT:
        decide(dut_resp, NOT_CLEARING, what, &errors);
        errors += expect_word("HIST_SHIFT", data, (unsigned)s.shift_i | ((unsigned)s.shift_q << 8));
        break;
    case ZQS_REG_CAPTURE_CTRL:
        decide(dut_resp, NOT_CLEARING, what, &errors);
        errors += expect_word("CAPTURE_CTRL", data, s.capture_ctrl);
        break;
    case ZQS_REG_MOMENT_SELECT:
        decide(dut_resp, NOT_CLEARING, what, &errors);
        errors += expect_word("MOMENT_SELECT", data,
                              (unsigned)s.moment_channel | ((unsigned)s.moment_state << 8));
        break;
    case ZQS_REG_CAPTURE_STATUS: {
        check_t *c = &s.checks[s.check_count];
        decide(dut_resp, NOT_CLEARING, what, &errors);
        if (s.check_count == CHECK_MAX)
            return errors + error("too many capture reads waiting");
        c->type = CHECK_CAPTURE_STATUS;
        c->lo = issue - READ_SLACK;
        c->hi = answer + READ_SLACK;
        c->epoch = s.capture_epoch;
        c->addr = addr;
        c->data = data;
        c->resp = dut_resp;
        s.check_count++;
        break;
    }
    default:
        decide(dut_resp, CLEARING, what, &errors);
        if (data != 0)
            errors += error("unlisted %s returns 0x%08x", what, data);
        break;
    }
    return errors;
}

/* BULK CHECKS */
static int64_t word_field(const unsigned int *w, int f)
{
    uint64_t raw = (uint64_t)w[2 * f] | ((uint64_t)(w[2 * f + 1] & 0xffffu) << 32);
    return (f == 0 || f == 3 || f == 4) ? (int64_t)raw
                                        : (int64_t)(raw ^ 0x800000000000ULL) - (int64_t)0x800000000000LL;
}

unsigned int zqs_moment_word(int channel, int state, int k)
{
    int f = k / 2;
    int64_t v = s.moment[channel & 0xff][state % 3][f % ZQS_FIELDS];
    if (k % 2 == 0)
        return (unsigned int)((uint64_t)v & 0xffffffffu);
    if (f == 0 || f == 3 || f == 4)
        return (unsigned int)(((uint64_t)v >> 32) & 0xffffu);
    return (unsigned int)(int32_t)(v >> 32);
}

int zqs_check_moments(const unsigned int words[ZQS_MOMENT_WORDS])
{
    int before = s.errors;
    int reported = 0;
    int64_t dut_total = 0;
    int64_t model_total = 0;
    ensure_ready();

    for (int e = 0; e < ZQS_CHANNELS * ZQS_STATES; e++) {
        dut_total += word_field(&words[12 * e], 0);
        model_total += s.moment[e / 3][e % 3][0];
    }
    if (s.moment_pending_count > 0) {
        int64_t taken = dut_total - model_total;
        if (taken < 0 || taken > s.moment_pending_count)
            error("moments hold %lld records, model %lld and up to %d more around a clear end",
                  (long long)dut_total, (long long)model_total, s.moment_pending_count);
        else
            settle_moments(s.moment_pending_count - (int)taken);
    }

    for (int e = 0; e < ZQS_CHANNELS * ZQS_STATES; e++) {
        for (int k = 0; k < 12; k++) {
            unsigned int expected = zqs_moment_word(e / 3, e % 3, k);
            if (words[12 * e + k] != expected) {
                if (reported++ < REPORT_MAX)
                    error("MOMENT[%d] of channel %d state %d is 0x%08x, model 0x%08x", k, e / 3,
                          e % 3, words[12 * e + k], expected);
                else
                    s.errors++;
            }
        }
    }
    return s.errors - before;
}

unsigned int zqs_bin(int bin)
{
    return s.bin[bin & (ZQS_BINS - 1)];
}

int zqs_check_hist(const unsigned int bins[ZQS_BINS])
{
    int before = s.errors;
    int reported = 0;
    int64_t dut_total = 0;
    int64_t model_total = 0;
    ensure_ready();

    for (int b = 0; b < ZQS_BINS; b++) {
        dut_total += bins[b];
        model_total += s.bin[b];
    }
    if (s.hist_pending_count > 0) {
        int64_t taken = dut_total - model_total;
        if (taken < 0 || taken > s.hist_pending_count)
            error("histogram holds %lld records, model %lld and up to %d more around a clear end",
                  (long long)dut_total, (long long)model_total, s.hist_pending_count);
        else
            settle_hist(s.hist_pending_count - (int)taken);
    }

    for (int b = 0; b < ZQS_BINS; b++) {
        if (bins[b] != s.bin[b]) {
            if (reported++ < REPORT_MAX)
                error("HIST[%d] (x %d, y %d) is %u, model %u", b, b % 64, b / 64, bins[b],
                      s.bin[b]);
            else
                s.errors++;
        }
    }
    return s.errors - before;
}

/* STATE */
int zqs_frozen(void)
{
    return s.frozen;
}

int zqs_capture_count(void)
{
    return s.capture_count;
}

int zqs_capture_running(void)
{
    return s.capture_running;
}

unsigned int zqs_capture_word(int n, int w)
{
    return s.capture_word[n & (ZQS_CAPTURE_DEPTH - 1)][w & 3];
}

long long zqs_labelled(void)
{
    return s.labelled;
}

long long zqs_hist_taken(void)
{
    return s.hist_taken;
}

long long zqs_settled(void)
{
    return s.settled;
}

int zqs_ambiguous(void)
{
    return s.moment_pending_count + s.hist_pending_count;
}

int zqs_pending_checks(void)
{
    return s.check_count;
}
