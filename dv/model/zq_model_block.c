#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "zq_model.h"
#include "zq_model_int.h"

/* TIMING ALLOWANCES OF THE MODEL */
#define TIMER_SPREAD     24   /* timer expires within TIMEOUT .. TIMEOUT + 24 */

/* HANDOVER AND WAITING (specification, Rounds). A round's closing cycle c is
   the last acceptance cycle in which an entry would still find it open; it is
   handed over in cycle max(c + HAND_DELAY, p + 1), p the previous handover or
   skip report. An entry accepted in cycle t is measured against the window
   base as it is in cycle t + BASE_VIEW. A resynchronisation whose second entry
   is accepted in cycle e keeps the held rounds handed over by e + RESYNC_BASE,
   abandons the others and reports its skipped range in e + RESYNC_SKIP. A
   round waits in the assembler from WAIT_DELAY cycles after its handover. */
#define HAND_DELAY       5
#define BASE_VIEW        3
#define RESYNC_BASE      4
#define RESYNC_SKIP      5
#define WAIT_DELAY       21
#define EXPECT_MARGIN    64   /* feedback latency and more, for zqm_expected_frame */
#define RECORD_REACH     25   /* a record reaches the assembler by acceptance + 25 */
#define KEPT_BEYOND      64   /* kept rounds past the end of the newest handover */
#define ABANDONED_MAX    4096
#define LEFT_MAX         256  /* items that left the queue, kept for rounds_in_flight */
#define HELD_MAX         64
#define SWAP_LOG_MAX     8192
#define SWAP_READS_MAX   256
#define NEVER            UINT64_MAX
#define GAP_COUNT_MAX    65535

enum { ROUND_OPEN, ROUND_CLOSED };
enum { KIND_UNSET = -1, KIND_REGULAR = 0, KIND_FINAL = 1 };
enum { ITEM_ROUND, ITEM_SKIP, ITEM_EPOCH };

typedef struct {
    uint16_t number;
    int state;
    int kind;
    uint64_t open_time;
    uint64_t seen_open;      /* latest cycle an entry found it open */
    uint64_t close_hi;       /* closed no later than this */
    uint64_t close_lo;       /* closed no earlier than this (DEPTH rule) */
    int handed;              /* handed over, or possibly so before a resynchronisation */
    uint64_t hand_lo;        /* its handover cycle, once handed */
    uint64_t hand_hi;
    int maybe_skipped;       /* closed, possibly abandoned by a resync */
    int checks;              /* CHECK_COUNT at close */
    int arrived_count;
    int count;               /* frame entries, fixed at close */
    uint8_t arrived[ZQM_CHANNELS];
    int8_t value[ZQM_CHANNELS];
    uint8_t leak[ZQM_CHANNELS];
    uint64_t arrival_time[ZQM_CHANNELS];
    uint16_t entry[512];     /* measurements by frame position, fixed at close */
} round_rec_t;

typedef struct {
    int type;
    uint16_t first;
    uint16_t last;
    round_rec_t *rd;
    uint64_t enter;          /* skipped range: first cycle it counts in the queue */
} item_t;

typedef struct {
    uint64_t cycle;
    uint16_t round;
    int status;
    int bank;
    int joins;               /* opened or joined a round */
    int mask;                /* banks allowed had there been no request */
    int swap_late;           /* reported as swap-late */
} swap_log_t;

typedef struct {
    uint64_t cycle;
    uint16_t candidate;
} swap_cand_t;

typedef struct {
    uint64_t cycle;          /* read issued, or refused request accepted */
    long long request;
} swap_read_t;

static struct {
    int ready;

    /* configuration */
    unsigned int map[ZQM_CHANNELS];
    unsigned int timeout;
    unsigned int depth;
    uint16_t round_start;

    /* parameters */
    unsigned int bank[2][ZQM_CHANNELS][ZQM_WORDS];
    uint8_t written[2][ZQM_CHANNELS][ZQM_STATES];
    uint8_t warned[2][ZQM_CHANNELS];
    unsigned int staging[3];

    /* tagger */
    uint32_t shot;
    uint16_t next_open;      /* oldest round not yet opened */
    int newest_valid;
    uint16_t newest;
    round_rec_t *held[HELD_MAX];   /* opened, not known to be handed over */
    int held_count;
    uint64_t last_hand_lo;   /* cycle of the last handover or skip report */
    uint64_t last_hand_hi;
    int oor_armed;
    uint16_t oor_round;
    uint64_t last_cycle;
    uint64_t abandoned[ABANDONED_MAX];  /* records of abandoned rounds, by acceptance cycle */
    int abandoned_count;

    /* output side */
    item_t *items;
    int item_head;
    int item_tail;
    int item_cap;
    uint16_t next_emit;
    uint64_t left_cycle[LEFT_MAX];  /* items that left the queue, by the cycle seen */
    long long left_rounds[LEFT_MAX];
    int left_next;
    int8_t prev_value[512];
    uint8_t prev_erased[512];
    uint64_t beats[160];
    int beat_count;
    uint64_t now;
    int now_valid;
    uint64_t expected[160];
    int expected_beats;

    /* swap */
    int active;
    int pending;
    uint16_t r_swap;
    uint64_t req_accept;
    uint64_t req_response;
    int window;              /* write accepted, outcome unknown */
    uint64_t win_accept;
    int cand_check;          /* R_swap bound check waiting for points */
    int cand_known;          /* response cycle known */
    uint16_t cand_base;
    swap_cand_t cands[SWAP_LOG_MAX];
    int cand_count;
    swap_log_t log[SWAP_LOG_MAX];
    int log_count;
    long long requests;
    long long completions;

    /* completion deadline of the last accepted request */
    int req_valid;
    int req_old;             /* bank active when it was requested */
    int req_immediate;       /* no round opened at the request */
    int prev_valid;          /* the request before it, for points accepted before it */
    int prev_old;
    uint16_t prev_r_swap;
    uint64_t prev_response;
    int base_reached;        /* window base at or above R_swap */
    uint64_t base_lo;        /* from this cycle at the earliest */
    uint64_t base_at;        /* no later than this */
    uint64_t seen;           /* every point accepted up to here given */
    swap_read_t reads[SWAP_READS_MAX];
    int read_count;

    /* counters, as bounds */
    long long cnt_lo[ZQM_COUNTERS];
    long long cnt_hi[ZQM_COUNTERS];

    int dut_erasure;         /* erasure flag of the next point's record, -1 unknown */

    int errors;
    int verbose;
    char message[512];
} m;

/* ERRORS */
static int error(const char *fmt, ...)
{
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(m.message, sizeof(m.message), fmt, ap);
    va_end(ap);
    m.errors++;
    if (m.verbose)
        fprintf(stderr, "zqm error: %s\n", m.message);
    return 1;
}

int zqm_errors(void)
{
    return m.errors;
}

const char *zqm_last_error(void)
{
    return m.message;
}

static void ensure_ready(void);

void zqm_set_verbose(int verbose)
{
    ensure_ready();
    m.verbose = verbose;
}

/* HELPERS */
static int diff16(uint16_t a, uint16_t b)
{
    return (int)(int16_t)(uint16_t)(a - b);
}

static void count(int index, long long n)
{
    m.cnt_lo[index] += n;
    m.cnt_hi[index] += n;
}

/* COUNTER EVENTS (specification, Counter timing). Every event is kept with
   the cycle e in which it shows at a port, or the cycles it lies between where
   no port shows it, and how many increments it makes (n_lo where it surely
   counts, n_hi where it may). A read accepted in cycle R after a clear
   accepted in cycle A counts the events with A + 5 <= e + D <= R. */
static const int counter_delay[ZQM_COUNTERS] = {4, 4, 4, 4, 4, 0, 0, 23, 5, 5, 1, 1, 1, 25, 3, 0};

typedef struct {
    uint64_t lo, hi;
    long long n_lo, n_hi;
} cevent_t;

static struct {
    cevent_t *ev;
    int count;
    int cap;
} cev[ZQM_COUNTERS];

static void log_event(int index, uint64_t lo, uint64_t hi, long long n_lo, long long n_hi)
{
    if (n_hi <= 0)
        return;
    if (cev[index].count == cev[index].cap) {
        cev[index].cap = cev[index].cap ? 2 * cev[index].cap : 256;
        cev[index].ev = (cevent_t *)realloc(cev[index].ev, cev[index].cap * sizeof(cevent_t));
    }
    cevent_t e = {lo, hi, n_lo, n_hi};
    cev[index].ev[cev[index].count++] = e;
}

static void events_reset(void)
{
    for (int k = 0; k < ZQM_COUNTERS; k++) {
        free(cev[k].ev);
        cev[k].ev = 0;
        cev[k].count = cev[k].cap = 0;
    }
}

long long zqm_counter_events(int index, unsigned long long from, unsigned long long to,
                             long long *hi)
{
    long long lo = 0;
    *hi = 0;
    if (index < 0 || index >= ZQM_COUNTERS)
        return 0;
    uint64_t d = (uint64_t)counter_delay[index];
    for (int k = 0; k < cev[index].count; k++) {
        const cevent_t *e = &cev[index].ev[k];
        uint64_t x_lo = e->lo + d;
        uint64_t x_hi = e->hi == NEVER ? NEVER : e->hi + d;
        if (x_hi < from || x_lo > to)
            continue;
        *hi += e->n_hi;
        if (x_lo >= from && x_hi <= to)
            lo += e->n_lo;
    }
    return lo;
}

static int map_enabled(int ch)
{
    return (m.map[ch] >> 31) & 1;
}

static int map_role(int ch)
{
    return (m.map[ch] >> 16) & 1;
}

static int map_index(int ch)
{
    return (m.map[ch] >> 8) & 0xff;
}

static void map_counts(int *checks, int *datas)
{
    *checks = 0;
    *datas = 0;
    for (int ch = 0; ch < ZQM_CHANNELS; ch++) {
        if (!map_enabled(ch))
            continue;
        if (map_role(ch))
            (*datas)++;
        else
            (*checks)++;
    }
}

static int expected_size(int kind)
{
    int checks, datas;
    map_counts(&checks, &datas);
    return kind == KIND_FINAL ? checks + datas : checks;
}

static int channel_position(int ch, int checks)
{
    return map_role(ch) ? checks + map_index(ch) : map_index(ch);
}

/* ITEM QUEUE */
static void item_push(item_t it)
{
    if (m.item_tail == m.item_cap) {
        int live = m.item_tail - m.item_head;
        if (m.item_head > m.item_cap / 2) {
            memmove(m.items, m.items + m.item_head, live * sizeof(item_t));
        } else {
            m.item_cap = m.item_cap ? 2 * m.item_cap : 256;
            item_t *grown = (item_t *)malloc(m.item_cap * sizeof(item_t));
            if (live)
                memcpy(grown, m.items + m.item_head, live * sizeof(item_t));
            free(m.items);
            m.items = grown;
        }
        m.item_head = 0;
        m.item_tail = live;
    }
    m.items[m.item_tail++] = it;
}

static item_t *item_front(void)
{
    return m.item_head < m.item_tail ? &m.items[m.item_head] : 0;
}

static void item_pop(void)
{
    item_t *it = &m.items[m.item_head];
    if (it->type != ITEM_EPOCH) {
        m.left_cycle[m.left_next] = m.now_valid ? m.now : m.last_cycle;
        m.left_rounds[m.left_next] = it->type == ITEM_ROUND ? 1 : diff16(it->last, it->first) + 1;
        m.left_next = (m.left_next + 1) % LEFT_MAX;
    }
    if (it->type == ITEM_ROUND)
        free(it->rd);
    m.item_head++;
}

static void items_clear(void)
{
    while (item_front())
        item_pop();
    m.item_head = m.item_tail = 0;
}

/* ROUNDS */
/* earliest closing cycle of a round that its timer closed: the cycle before
   an expiry of TIMEOUT at the earliest, and not before an entry found it open */
static uint64_t timer_close_lo(const round_rec_t *rd)
{
    uint64_t lo = rd->open_time + m.timeout - 1;
    return lo > rd->seen_open ? lo : rd->seen_open;
}

static void close_round(round_rec_t *rd, uint64_t close_hi);

/* Closed by an entry accepted at t. The entry that completes a round found it
   open, so t is its closing cycle. A force-close reads nothing of the round,
   whose timer may have expired before t. */
static void close_round_by_entry(round_rec_t *rd, uint64_t t, int completes)
{
    if (rd->state == ROUND_CLOSED)
        return;
    close_round(rd, t);
    if (completes)
        rd->close_lo = t;
}

static void close_round(round_rec_t *rd, uint64_t close_hi)
{
    if (rd->state == ROUND_CLOSED)
        return;
    int checks, datas;
    map_counts(&checks, &datas);
    if (rd->kind == KIND_UNSET)
        rd->kind = KIND_REGULAR;
    rd->state = ROUND_CLOSED;
    rd->close_hi = close_hi;
    rd->close_lo = timer_close_lo(rd);
    if (rd->close_lo > close_hi)
        rd->close_lo = close_hi;
    rd->count = rd->kind == KIND_FINAL ? checks + datas : checks;
    rd->checks = checks;
    for (int p = 0; p < rd->count; p++)
        rd->entry[p] = (uint16_t)zqm_measurement_entry(0, 1, 0);
    for (int ch = 0; ch < ZQM_CHANNELS; ch++) {
        if (!map_enabled(ch) || !rd->arrived[ch])
            continue;
        int pos = channel_position(ch, checks);
        if (pos < rd->count)
            rd->entry[pos] = (uint16_t)zqm_measurement_entry(rd->value[ch], rd->leak[ch],
                                                             rd->leak[ch]);
    }
    count(ZQM_CNT_TIMEOUT, rd->count - rd->arrived_count);
}

static int timer_started(const round_rec_t *rd, uint64_t t)
{
    return t >= rd->open_time + m.timeout;
}


static int held_find(uint16_t number)
{
    for (int k = 0; k < m.held_count; k++)
        if (m.held[k]->number == number)
            return k;
    return -1;
}

static uint64_t umax(uint64_t a, uint64_t b)
{
    return a > b ? a : b;
}

static uint64_t umin(uint64_t a, uint64_t b)
{
    return a < b ? a : b;
}

/* Closing cycle of a held round. One the model holds open closes by its timer
   (an expiry from TIMEOUT to TIMEOUT + 24 cycles after opening) or by an entry
   accepted from cycle `next` on (NEVER: by its timer only). */
static void close_range(const round_rec_t *rd, uint64_t next, uint64_t *lo, uint64_t *hi)
{
    if (rd->state == ROUND_CLOSED) {
        *lo = rd->close_lo;
        *hi = rd->close_hi;
        return;
    }
    uint64_t timer = rd->open_time + m.timeout - 1;
    *lo = umax(rd->seen_open, umin(next, timer));
    *hi = timer + TIMER_SPREAD;
}

/* handover cycle of held round n - 1 (the last handover for n = 0), in order
   and at most one per cycle */
static void hand_range(int n, uint64_t *lo, uint64_t *hi)
{
    uint64_t l = m.last_hand_lo, h = m.last_hand_hi;
    for (int k = 0; k < n && k < m.held_count; k++) {
        uint64_t cl, ch;
        close_range(m.held[k], NEVER, &cl, &ch);
        l = umax(cl + HAND_DELAY, l + 1);
        h = umax(ch + HAND_DELAY, h + 1);
    }
    *lo = l;
    *hi = h;
}

/* held rounds, from the oldest, handed over by cycle `by` at the latest
   (sure) or possibly */
static int hand_count(uint64_t by, int sure)
{
    uint64_t l = m.last_hand_lo, h = m.last_hand_hi;
    int k = 0;
    for (; k < m.held_count; k++) {
        uint64_t cl, ch;
        close_range(m.held[k], NEVER, &cl, &ch);
        l = umax(cl + HAND_DELAY, l + 1);
        h = umax(ch + HAND_DELAY, h + 1);
        if ((sure ? h : l) > by)
            break;
    }
    return k;
}

/* base of the window: definitely handed below h_def, possibly below h_pos */
static uint16_t h_def(void)
{
    return m.held_count ? m.held[0]->number : m.next_open;
}

static void base_moved(uint64_t lo, uint64_t hi)
{
    if (m.req_valid && !m.base_reached && diff16(h_def(), m.r_swap) >= 0) {
        m.base_reached = 1;
        m.base_lo = lo;
        m.base_at = hi;
    }
}

/* The first n held rounds are handed over, each no later than cycle by. One
   still open closed by its timer early enough for that. */
static void held_pop(int n, uint64_t by)
{
    for (int k = 0; k < n; k++) {
        round_rec_t *rd = m.held[k];
        if (rd->state != ROUND_CLOSED)
            close_round(rd, by >= HAND_DELAY ? by - HAND_DELAY : 0);
        uint64_t cl, ch;
        close_range(rd, NEVER, &cl, &ch);
        rd->hand_lo = umax(cl + HAND_DELAY, m.last_hand_lo + 1);
        rd->hand_hi = umax(umin(umax(ch + HAND_DELAY, m.last_hand_hi + 1), by), rd->hand_lo);
        rd->handed = 1;
        m.last_hand_lo = rd->hand_lo;
        m.last_hand_hi = rd->hand_hi;
        log_event(ZQM_CNT_TIMEOUT, rd->hand_lo, rd->hand_hi, rd->count - rd->arrived_count,
                  rd->count - rd->arrived_count);
        /* the base passes R_swap with the handover of the round below it */
        if (m.req_valid && !m.base_reached && diff16((uint16_t)(rd->number + 1), m.r_swap) >= 0) {
            m.base_reached = 1;
            m.base_lo = rd->hand_lo;
            m.base_at = rd->hand_hi;
        }
    }
    memmove(m.held, m.held + n, (m.held_count - n) * sizeof(round_rec_t *));
    m.held_count -= n;
    base_moved(m.last_hand_lo, m.last_hand_hi);
}

/* held rounds an entry accepted in cycle t may find below the window base */
static int h_pos_count(uint64_t t)
{
    return hand_count(t + BASE_VIEW, 0);
}

/* The entry accepted in cycle t finds every timer that expired by t expired,
   and every round handed over by t + BASE_VIEW below the base. */
static void advance(uint64_t t)
{
    for (int k = 0; k < m.held_count; k++) {
        round_rec_t *rd = m.held[k];
        if (rd->state == ROUND_OPEN && t >= rd->open_time + m.timeout + TIMER_SPREAD)
            close_round(rd, rd->open_time + m.timeout + TIMER_SPREAD - 1);
    }
    int n = hand_count(t + BASE_VIEW, 1);
    while (n > 0 && m.held[n - 1]->state != ROUND_CLOSED)
        n--;
    if (n)
        held_pop(n, t + BASE_VIEW);
}

/* DEPTH RULE
 *
 * Every round that leaves the block is checked against the rule of the round
 * buffer: while more than DEPTH rounds wait (not counting the round being
 * emitted), the oldest waiting round is dropped. A round r is decided when it
 * is the oldest waiting round; with waiting in round order, more than DEPTH
 * rounds wait behind it exactly when the DEPTH-th round after it waits. So
 *
 *   an emitted round r is an error when the DEPTH-th round after it surely
 *   waited before the emitter can have taken r (a required drop missed), and
 *   a dropped round r is an error when the DEPTH-th round after it cannot
 *   have waited by the time the gap frame naming r was written (a drop the
 *   rule did not require).
 *
 * When a round waits follows from its closing (the entry that completed or
 * force-closed it, or the timer interval), the handover in round order at most
 * one per cycle, and the delays from closing to handover and from handover to
 * waiting. When the emitter took a round, or wrote a gap frame, follows from
 * the m_axis_det handshakes: the output FIFO holds OUT_FIFO_BEATS beats, so a
 * beat cannot be written before the beat OUT_FIFO_BEATS (plus the emitter's
 * own stages) ahead of it has left, and it is written soon after room appears
 * and no later than it shows on the port. */
#define OUT_FIFO_BEATS   128  /* frame output FIFO of the configuration */
#define EMIT_LATENCY     4    /* cycles from room and a ready round to the write */
#define DROP_MARGIN      1    /* order of a round's waiting and a take in one cycle */
#define DROP_BEFORE_GAP  11   /* a dropped round is counted by reads from L - 10, L the
                                 transfer of its gap frame, so it is dropped by L - 11 */
#define QUEUE_DROP_AT    31   /* queue entries that force a drop */
#define BEAT_RING        4096

enum { DCHK_EMITTED, DCHK_DROPPED };

typedef struct {
    int kind;
    uint16_t round;          /* the round decided */
    int depth;
    int left;                /* counted rounds after it still to leave before the target */
    uint64_t t;              /* emitted: earliest take; dropped: latest drop */
    int permitted;           /* dropped: the queue-full rule may have dropped it */
    int frozen;              /* the target has left: its bounds */
    uint16_t q_round;
    uint64_t q_lo, q_hi;
} dchk_t;

typedef struct {
    uint64_t lo, hi;         /* waiting bounds, NEVER for none */
    uint16_t round;
    int found;               /* the target is opened */
    int settled;             /* every round up to it is closed */
} dwait_t;

static struct {
    int on;
    uint64_t cycle;
    uint64_t seen;           /* every point accepted up to here given */
    uint64_t popped;         /* beats taken from m_axis_det since reset */
    uint64_t pop_at[BEAT_RING];
    uint64_t valid_at[BEAT_RING];
    int valid_known;
    uint64_t frame_start;
    int have_prev;
    uint64_t prev_take_lo;   /* earliest take of the last frame */
    uint64_t prev_free_hi;   /* latest cycle its last beat was written */
    int gaps_since;          /* gap frames since the last detector frame */
    long long gap_start;     /* first beat of the gap frame being read */
    uint64_t gap_enter_lo;   /* earliest cycle its beat can have entered the output */
    int gap_items;           /* dropped rounds and skipped ranges of it read so far */
    long long queue_checked; /* emitted rounds checked against the queue-full rule */
    long long queue_slack;
    dchk_t *chk;
    int chk_count;
    int chk_cap;
    long long checked[2];
    long long permitted;
    long long min_slack[2];
} dq;

static uint64_t uadd(uint64_t a, uint64_t b)
{
    return a == NEVER || b == NEVER || a + b < a ? NEVER : a + b;
}

static void depth_reset(void)
{
    free(dq.chk);
    memset(&dq, 0, sizeof(dq));
    dq.min_slack[0] = dq.min_slack[1] = -1;
    dq.queue_slack = -1;
}

/* cycle beat k left the port; 0 for a beat before the first */
static uint64_t pop_cycle(long long k)
{
    if (k < 0)
        return 0;
    if ((uint64_t)k >= dq.popped)
        return NEVER;
    if (dq.popped - (uint64_t)k > BEAT_RING)
        return 0;
    return dq.pop_at[k % BEAT_RING];
}

static uint64_t valid_cycle(long long k)
{
    if (k < 0 || (uint64_t)k >= dq.popped || dq.popped - (uint64_t)k > BEAT_RING)
        return NEVER;
    return dq.valid_at[k % BEAT_RING];
}

/* earliest cycle beat k can have entered the output: the output holds
   OUT_FIFO_BEATS beats, and a beat may enter in the cycle before the pop
   that makes room for it */
static uint64_t room_lo(long long k)
{
    uint64_t pop = pop_cycle(k - OUT_FIFO_BEATS);
    return pop ? pop - 1 : 0;
}

/* cycle from which the FIFO surely had room for beat k */
static uint64_t room_hi(long long k)
{
    if (k < OUT_FIFO_BEATS)
        return 0;
    return uadd(pop_cycle(k - OUT_FIFO_BEATS), 1);
}

static int dq_counts(const round_rec_t *rd, int all)
{
    return all || !rd->maybe_skipped;
}

/* Waiting bounds of the left-th counted round from the head of the queue
   (all: rounds that may have been abandoned by a resynchronisation count too).
   A round waits WAIT_DELAY cycles after its handover. Rounds still held are
   handed over in order from the last handover, and close by their timers or by
   entries after the points seen. */
static dwait_t depth_wait(int left, int all)
{
    dwait_t w = {NEVER, NEVER, 0, 0, 1};
    uint64_t prev_lo = m.last_hand_lo, prev_hi = m.last_hand_hi;
    int n = 0;
    for (int k = m.item_head; k < m.item_tail; k++) {
        item_t *it = &m.items[k];
        if (it->type == ITEM_EPOCH)
            return w;        /* none in this run */
        if (it->type != ITEM_ROUND)
            continue;
        round_rec_t *rd = it->rd;
        uint64_t hl, hh;
        if (rd->handed) {
            hl = rd->hand_lo;
            hh = rd->hand_hi;
        } else {
            uint64_t cl, ch;
            close_range(rd, dq.seen + 1, &cl, &ch);
            if (rd->state != ROUND_CLOSED)
                w.settled = 0;
            hl = prev_lo = umax(cl + HAND_DELAY, prev_lo + 1);
            hh = prev_hi = umax(ch + HAND_DELAY, prev_hi + 1);
        }
        if (dq_counts(rd, all) && ++n == left) {
            w.lo = hl + WAIT_DELAY;
            w.hi = hh + WAIT_DELAY;
            w.round = rd->number;
            w.found = 1;
            return w;
        }
    }
    /* not opened yet: closes after the points seen */
    w.lo = umax(dq.seen + 1 + HAND_DELAY, prev_lo + 1) + WAIT_DELAY;
    w.hi = NEVER;
    w.settled = 0;
    return w;
}

/* QUEUE-FULL RULE
 * The queue holds waiting rounds and skipped ranges, each from WAIT_DELAY
 * cycles after its handover or report, and drops the oldest waiting round once
 * QUEUE_DROP_AT entries are filled. Entries behind the head leave only after
 * it, so the entries counted from the head are filled whatever a round being
 * emitted counts for. */

/* Cycles in which the n-th entry from the head (1 for the head) enters the
   queue; 0 when fewer are known. sure: rounds that a resynchronisation may
   have abandoned are left out, as their skipped range may hold them. */
static int queue_entry(int n, int sure, uint64_t *lo, uint64_t *hi)
{
    uint64_t prev_lo = m.last_hand_lo, prev_hi = m.last_hand_hi;
    int count = 0;
    for (int k = m.item_head; k < m.item_tail; k++) {
        item_t *it = &m.items[k];
        if (it->type == ITEM_EPOCH)
            return 0;
        uint64_t l, h;
        int counts = 1;
        if (it->type == ITEM_SKIP) {
            l = h = it->enter;
        } else if (it->rd->handed) {
            l = it->rd->hand_lo + WAIT_DELAY;
            h = it->rd->hand_hi + WAIT_DELAY;
            counts = !sure || !it->rd->maybe_skipped;
        } else {
            uint64_t cl, ch;
            close_range(it->rd, dq.seen + 1, &cl, &ch);
            prev_lo = umax(cl + HAND_DELAY, prev_lo + 1);
            prev_hi = umax(ch + HAND_DELAY, prev_hi + 1);
            l = prev_lo + WAIT_DELAY;
            h = prev_hi + WAIT_DELAY;
        }
        if (counts && ++count == n) {
            *lo = l;
            *hi = h;
            return 1;
        }
    }
    return 0;
}

/* entries from the head that can have entered the queue by cycle `by`, up to
   QUEUE_DROP_AT */
static int queue_fill_max(uint64_t by)
{
    int n = 0;
    uint64_t lo, hi;
    while (n < QUEUE_DROP_AT && queue_entry(n + 1, 0, &lo, &hi) && lo <= by)
        n++;
    return n;
}

static void dq_slack(int kind, long long slack)
{
    if (dq.min_slack[kind] < 0 || slack < dq.min_slack[kind])
        dq.min_slack[kind] = slack;
}

/* 1 when the check is decided */
static int depth_eval(dchk_t *c, int final)
{
    dwait_t w;
    if (c->frozen) {
        w.lo = c->q_lo;
        w.hi = c->q_hi;
        w.round = c->q_round;
        w.found = 1;
        w.settled = 1;
    } else {
        w = depth_wait(c->left, c->kind == DCHK_DROPPED);
    }
    if (c->kind == DCHK_EMITTED) {
        if (w.hi != NEVER && w.hi + DROP_MARGIN < c->t) {
            error("DEPTH %d: round %u was emitted, taken no earlier than cycle %llu, but round "
                  "%u, the %d-th after it, waited by cycle %llu, so more than DEPTH rounds "
                  "waited and round %u must have been dropped",
                  c->depth, c->round, (unsigned long long)c->t, w.round, c->depth,
                  (unsigned long long)w.hi, c->round);
            return 1;
        }
        if (!final && dq.seen < c->t)
            return 0;
        dq.checked[c->kind]++;
        if (w.hi != NEVER)
            dq_slack(c->kind, (long long)(w.hi + DROP_MARGIN - c->t));
        return 1;
    }
    if (c->permitted) {
        dq.checked[c->kind]++;
        dq.permitted++;
        return 1;
    }
    if (w.lo != NEVER && w.lo > c->t + DROP_MARGIN) {
        error("DEPTH %d: round %u was dropped, by cycle %llu at the latest, but round %u, the "
              "%d-th after it, cannot have waited before cycle %llu, so no more than DEPTH "
              "rounds waited",
              c->depth, c->round, (unsigned long long)c->t, w.round, c->depth,
              (unsigned long long)w.lo);
        return 1;
    }
    if (w.lo == NEVER) {
        error("DEPTH %d: round %u was dropped, but fewer than %d rounds followed it in its run, "
              "so no more than DEPTH rounds waited",
              c->depth, c->round, c->depth);
        return 1;
    }
    if (!final && !(w.found && w.settled))
        return 0;
    dq.checked[c->kind]++;
    dq_slack(c->kind, (long long)(c->t + DROP_MARGIN - w.lo));
    return 1;
}

static void depth_settle(int final)
{
    int kept = 0;
    for (int k = 0; k < dq.chk_count; k++)
        if (!depth_eval(&dq.chk[k], final))
            dq.chk[kept++] = dq.chk[k];
    dq.chk_count = kept;
}

/* A restart starts a new run: rounds still counted toward a check never come. */
static void depth_epoch(void)
{
    if (!dq.on)
        return;
    for (int k = 0; k < dq.chk_count; k++) {
        dchk_t *c = &dq.chk[k];
        if (!c->frozen) {
            c->frozen = 1;
            c->q_lo = c->q_hi = NEVER;
            c->q_round = (uint16_t)(c->round + c->depth);
        }
    }
    depth_settle(1);
}

static void depth_add(int kind, const round_rec_t *rd, uint64_t t, int permitted)
{
    if (dq.chk_count == dq.chk_cap) {
        dq.chk_cap = dq.chk_cap ? 2 * dq.chk_cap : 64;
        dq.chk = (dchk_t *)realloc(dq.chk, dq.chk_cap * sizeof(dchk_t));
    }
    dchk_t c = {kind, rd->number, (int)m.depth, (int)m.depth, t, permitted, 0, 0, 0, 0};
    dq.chk[dq.chk_count++] = c;
}

/* The round at the head of the queue leaves: earlier checks count it. */
static void depth_leave(const round_rec_t *rd)
{
    dwait_t own = depth_wait(1, 1);
    for (int k = 0; k < dq.chk_count; k++) {
        dchk_t *c = &dq.chk[k];
        if (c->frozen || !dq_counts(rd, c->kind == DCHK_DROPPED))
            continue;
        if (--c->left == 0) {
            c->frozen = 1;
            c->q_lo = own.lo;
            c->q_hi = own.hi;
            c->q_round = rd->number;
        }
    }
}

/* beats of a round's frame */
static int frame_beats(const round_rec_t *rd)
{
    return (rd->count + 2 + 3) / 4;
}

/* Latest cycle by which the emitter, free and with a round waiting, has taken
   it: once the last detector frame is written, every gap frame since with a
   cycle each, and the FIFO has room for the frame through beat `last`. */
static uint64_t take_bound(uint64_t wait_hi, long long last)
{
    uint64_t t = umax(wait_hi, dq.have_prev ? dq.prev_free_hi : 0);
    t = umax(uadd(t, (uint64_t)dq.gaps_since), room_hi(last));
    return uadd(t, EMIT_LATENCY);
}

/* The frame of round rd (at the head of the queue) was read from the port.
   The emitter took it no earlier than the output could take its first beat
   (a frame streamed into the output), and no later than the output surely had
   room for the whole frame (a frame that waits for room). */
static void depth_emitted(const round_rec_t *rd, int beats)
{
    if (!dq.on) {
        log_event(ZQM_CNT_FRAMES, 0, NEVER, 1, 1);
        return;
    }
    long long s = (long long)dq.frame_start;
    dwait_t own = depth_wait(1, 1);
    /* CNT_FRAMES: its last beat entered the output once the round waited and
       the output had room, and two cycles before its transfer at the latest */
    long long last = s + beats - 1;
    log_event(ZQM_CNT_FRAMES, umax(own.lo, room_lo(last)), pop_cycle(last) - 2, 1, 1);
    /* a beat shows on the port two cycles after it enters the output at the earliest */
    if (valid_cycle(s) < own.lo + 2)
        error("round %u: frame on the port in cycle %llu, but the round cannot wait before "
              "cycle %llu",
              rd->number, (unsigned long long)valid_cycle(s), (unsigned long long)own.lo);
    uint64_t take_lo = umax(own.lo, room_lo(s));
    if (dq.have_prev)
        take_lo = umax(take_lo, dq.prev_take_lo + 1);
    int room_beats = beats < OUT_FIFO_BEATS ? beats : OUT_FIFO_BEATS;
    uint64_t take_hi = umin(take_bound(own.hi, s + room_beats - 1), valid_cycle(s));
    uint64_t free_hi = umax(uadd(take_hi, (uint64_t)beats - 1), room_hi(s + beats - 1));
    free_hi = umin(uadd(free_hi, EMIT_LATENCY), valid_cycle(s + beats - 1));
    /* a missed queue-full drop: the queue surely held QUEUE_DROP_AT entries from
       this round before the emitter can have taken it */
    uint64_t full_lo, full_hi;
    if (queue_entry(QUEUE_DROP_AT, 1, &full_lo, &full_hi)) {
        if (full_hi + DROP_MARGIN < take_lo)
            error("queue full: round %u was emitted, taken no earlier than cycle %llu, but %d "
                  "entries from it were queued by cycle %llu, so it must have been dropped",
                  rd->number, (unsigned long long)take_lo, QUEUE_DROP_AT,
                  (unsigned long long)full_hi);
        long long slack = (long long)(full_hi + DROP_MARGIN) - (long long)take_lo;
        if (slack >= 0 && (dq.queue_slack < 0 || slack < dq.queue_slack))
            dq.queue_slack = slack;
    }
    dq.queue_checked++;
    depth_leave(rd);
    depth_add(DCHK_EMITTED, rd, take_lo, 0);
    dq.have_prev = 1;
    dq.prev_take_lo = take_lo;
    dq.prev_free_hi = free_hi;
    dq.gaps_since = 0;
}

/* a gap frame was read from the port */
static void depth_gap_begin(void)
{
    if (!dq.on)
        return;
    long long s = (long long)dq.frame_start;
    dq.gap_start = s;
    dq.gap_items = 0;
    dq.gap_enter_lo = room_lo(s);
    if (dq.have_prev)
        dq.prev_take_lo = umax(dq.prev_take_lo + 1, room_lo(s));
    else
        dq.prev_take_lo = room_lo(s);
}

/* after the items of the gap frame */
static void depth_gap_end(void)
{
    if (!dq.on) {
        log_event(ZQM_CNT_GAP_FRAMES, 0, NEVER, 1, 1);
        return;
    }
    /* CNT_GAP_FRAMES: its beat entered the output after every drop it names */
    log_event(ZQM_CNT_GAP_FRAMES, dq.gap_enter_lo, pop_cycle(dq.gap_start) - 2, 1, 1);
    dq.have_prev = 1;
    dq.gaps_since++;
}

/* an item of the gap frame being read, at the head of the queue */
static void depth_gap_item(const item_t *it)
{
    if (!dq.on) {
        if (it->type == ITEM_ROUND)
            log_event(ZQM_CNT_DROPPED_ROUNDS, 0, NEVER, !it->rd->maybe_skipped, 1);
        return;
    }
    if (it->type == ITEM_SKIP) {
        dq.gap_items++;
        return;
    }
    if (it->type != ITEM_ROUND)
        return;
    const round_rec_t *rd = it->rd;
    /* Dropped no later than the gap frame showed on the port, DROP_BEFORE_GAP
       before its transfer, and than the emitter would have taken it as the
       oldest waiting round: free, and room for a gap frame and its frame. */
    dwait_t own = depth_wait(1, 1);
    uint64_t t = umin(take_bound(own.hi, dq.gap_start + frame_beats(rd)),
                      valid_cycle(dq.gap_start));
    uint64_t gap_pop = pop_cycle(dq.gap_start);
    if (gap_pop != NEVER && gap_pop >= DROP_BEFORE_GAP)
        t = umin(t, gap_pop - DROP_BEFORE_GAP);
    /* The queue-full rule may have dropped it when the entries of this gap frame
       ahead of it, a round being emitted and the entries from it that can have
       been queued by its latest drop fill QUEUE_DROP_AT. */
    int permitted = dq.gap_items + 1 + queue_fill_max(uadd(t, DROP_MARGIN)) >= QUEUE_DROP_AT;
    dq.gap_items++;
    /* CNT_DROPPED_ROUNDS: dropped while it waited; a round that may have been
       abandoned by a resynchronisation may be counted as skipped instead */
    log_event(ZQM_CNT_DROPPED_ROUNDS, own.lo, gap_pop - DROP_BEFORE_GAP, !rd->maybe_skipped, 1);
    if (!rd->maybe_skipped)
        dq.gap_enter_lo = umax(dq.gap_enter_lo, own.lo);
    depth_leave(rd);
    /* a round that may have been abandoned by a resynchronisation may be skipped */
    if (!rd->maybe_skipped)
        depth_add(DCHK_DROPPED, rd, t, permitted);
}

/* one beat of m_axis_det left the port */
static void depth_beat(int first)
{
    if (!dq.on)
        return;
    if (first)
        dq.frame_start = dq.popped;
    if (!dq.valid_known)
        dq.valid_at[dq.popped % BEAT_RING] = dq.cycle;
    dq.pop_at[dq.popped % BEAT_RING] = dq.cycle;
    dq.popped++;
    dq.valid_known = 0;
}

void zqm_out_cycle(unsigned long long cycle, int tvalid, unsigned long long seen)
{
    ensure_ready();
    dq.on = 1;
    dq.cycle = cycle;
    if (seen > dq.seen)
        dq.seen = seen;
    if (tvalid && !dq.valid_known) {
        dq.valid_at[dq.popped % BEAT_RING] = cycle;
        dq.valid_known = 1;
    }
    if (dq.chk_count)
        depth_settle(0);
}

void zqm_queue_summary(long long *checked, long long *slack)
{
    ensure_ready();
    *checked = dq.queue_checked;
    *slack = dq.queue_slack;
}

void zqm_depth_summary(long long *emitted, long long *dropped, long long *permitted,
                       long long *emitted_slack, long long *dropped_slack)
{
    ensure_ready();
    *emitted = dq.checked[DCHK_EMITTED];
    *dropped = dq.checked[DCHK_DROPPED];
    *permitted = dq.permitted;
    *emitted_slack = dq.min_slack[DCHK_EMITTED];
    *dropped_slack = dq.min_slack[DCHK_DROPPED];
}

/* RESET AND CONFIGURATION */
void zqm_reset(void)
{
    int verbose = m.ready ? m.verbose : 1;
    int errors = m.errors;
    char message[sizeof(m.message)];
    memcpy(message, m.message, sizeof(message));
    items_clear();
    free(m.items);
    memset(&m, 0, sizeof(m));
    m.ready = 1;
    m.verbose = verbose;
    m.errors = errors;
    memcpy(m.message, message, sizeof(message));
    depth_reset();
    events_reset();
    m.timeout = 0x10000;
    m.depth = 16;
    m.dut_erasure = -1;
    for (int p = 0; p < 512; p++)
        m.prev_erased[p] = 1;
}

static void ensure_ready(void)
{
    if (!m.ready)
        zqm_reset();
}

int zqm_write_map(int channel, unsigned int word)
{
    ensure_ready();
    if (channel < 0 || channel >= ZQM_CHANNELS)
        return 1;
    if ((word >> 31) & 1) {
        int role = (word >> 16) & 1, index = (word >> 8) & 0xff;
        for (int ch = 0; ch < ZQM_CHANNELS; ch++)
            if (ch != channel && map_enabled(ch) && map_role(ch) == role && map_index(ch) == index)
                return 1;
    }
    m.map[channel] = word;
    return 0;
}

unsigned int zqm_map_counts(void)
{
    ensure_ready();
    int checks, datas;
    map_counts(&checks, &datas);
    return (unsigned int)checks | ((unsigned int)datas << 16);
}

int zqm_enable_allowed(void)
{
    ensure_ready();
    int checks, datas;
    map_counts(&checks, &datas);
    if (checks < 1)
        return 0;
    uint8_t seen[2][256];
    memset(seen, 0, sizeof(seen));
    for (int ch = 0; ch < ZQM_CHANNELS; ch++)
        if (map_enabled(ch))
            seen[map_role(ch)][map_index(ch)] = 1;
    for (int k = 0; k < checks; k++)
        if (!seen[0][k])
            return 0;
    for (int k = 0; k < datas; k++)
        if (!seen[1][k])
            return 0;
    return 1;
}

void zqm_set_static(unsigned int timeout, unsigned int depth, unsigned int round_start)
{
    ensure_ready();
    m.timeout = timeout & 0xffffff;
    m.depth = depth;
    m.round_start = (uint16_t)round_start;
}

void zqm_clear_counters(void)
{
    ensure_ready();
    memset(m.cnt_lo, 0, sizeof(m.cnt_lo));
    memset(m.cnt_hi, 0, sizeof(m.cnt_hi));
}

/* PARAMETERS */
void zqm_write_param(int bank, int channel, int state, int word, unsigned int value)
{
    ensure_ready();
    if (bank < 0 || bank > 1 || channel < 0 || channel >= ZQM_CHANNELS || state < 0 ||
        state >= ZQM_STATES || word < 0 || word > 3)
        return;
    m.bank[bank][channel][4 * state + word] = value;
    if (word == 3)
        m.written[bank][channel][state] = 1;
}

void zqm_write_param_window(int shadow_bank, int channel, int state, int word,
                            unsigned int value)
{
    ensure_ready();
    if (word >= 0 && word < 3) {
        m.staging[word] = value;
        return;
    }
    for (int w = 0; w < 3; w++)
        zqm_write_param(shadow_bank, channel, state, w, m.staging[w]);
    zqm_write_param(shadow_bank, channel, state, 3, value);
}

unsigned int zqm_read_param(int bank, int channel, int state, int word)
{
    ensure_ready();
    if (bank < 0 || bank > 1 || channel < 0 || channel >= ZQM_CHANNELS || state < 0 ||
        state >= ZQM_STATES || word < 0 || word > 3)
        return 0;
    return m.bank[bank][channel][4 * state + word];
}

static int params_ready(int bank, int ch)
{
    unsigned int *w = m.bank[bank][ch];
    int three = (w[2] >> 21) & 1;
    return m.written[bank][ch][0] && m.written[bank][ch][1] && (!three || m.written[bank][ch][2]);
}

/* SWAP */
int zqm_active_bank(void)
{
    ensure_ready();
    return m.active;
}

int zqm_swap_pending(void)
{
    ensure_ready();
    return m.pending;
}

static uint16_t swap_candidate(void)
{
    return m.newest_valid ? (uint16_t)(m.newest + 1) : h_def();
}

/* the swap completes, ACTIVE_BANK showing the new bank from a cycle from lo to hi */
static uint64_t swap_due(void);

static void swap_complete(uint64_t lo, uint64_t hi)
{
    log_event(ZQM_CNT_SWAPS, lo, hi, 1, 1);
    m.active ^= 1;
    m.pending = 0;
    m.completions++;
    m.cnt_lo[ZQM_CNT_SWAPS]++;
}

static int classifies(int status)
{
    return status != ZQM_ST_UNMAPPED && status != ZQM_ST_OVERRUN;
}

/* Cycles from which the round condition of the last request may hold (lo) and
   surely holds (hi). The window base reaches R_swap in the handover cycle of
   the last round below it. NEVER while a round below R_swap is not opened. */
static void swap_condition(uint64_t *lo, uint64_t *hi)
{
    if (m.base_reached) {
        *lo = m.base_lo;
        *hi = m.base_at;
        return;
    }
    if (diff16(m.r_swap, m.next_open) > 0) {
        *lo = *hi = NEVER;
        return;
    }
    int below = 0;
    while (below < m.held_count && diff16(m.held[below]->number, m.r_swap) < 0)
        below++;
    hand_range(below, lo, hi);
}

/* Bounds of X, the first cycle after the request took effect (from its
   acceptance to its response) in which the round condition holds. The swap
   completes in X or X + 1, whatever the input. */
static void swap_x(uint64_t *lo, uint64_t *hi)
{
    uint64_t cl, ch;
    swap_condition(&cl, &ch);
    *lo = umax(cl, m.req_accept + 1);
    *hi = umax(ch, m.req_response + 1);
}

/* Latest cycle in which a STATUS read of the last request may be issued and
   still show it pending. STATUS shows the swap from the cycle after its
   completion, so from X + 2 at the latest, and a read issued in cycle r
   shows the registers of cycle r + 2 or later. */
static uint64_t swap_due(void)
{
    uint64_t lo, hi;
    swap_x(&lo, &hi);
    return hi == NEVER ? NEVER : hi - 1;
}

/* latest first cycle of ACTIVE_BANK showing the new bank */
static uint64_t swap_shown(void)
{
    uint64_t lo, hi;
    swap_x(&lo, &hi);
    return uadd(hi, 2);
}

/* pending reads are checked once every point accepted up to them is known */
static void swap_reads_settle(uint64_t seen)
{
    if (seen > m.seen)
        m.seen = seen;
    int kept = 0;
    for (int k = 0; k < m.read_count; k++) {
        swap_read_t *r = &m.reads[k];
        if (r->cycle > m.seen) {
            m.reads[kept++] = *r;
            continue;
        }
        if (!m.req_valid || r->request != m.requests)
            continue;
        uint64_t due = swap_due();
        if (due < r->cycle)
            error("swap pending at cycle %llu, but the request accepted at cycle %llu "
                  "(R_swap %u) must show complete from cycle %llu",
                  (unsigned long long)r->cycle, (unsigned long long)m.req_accept, m.r_swap,
                  (unsigned long long)due);
    }
    m.read_count = kept;
}

static void swap_read_note(uint64_t cycle)
{
    if (!m.req_valid)
        return;
    swap_read_t r = {cycle, m.requests};
    if (m.read_count == SWAP_READS_MAX)
        m.read_count--;
    m.reads[m.read_count++] = r;
}

int zqm_swap_status(unsigned long long issue_cycle, int pending, unsigned long long seen_cycle)
{
    ensure_ready();
    int before = m.errors;
    if (pending && !m.window)
        swap_read_note(issue_cycle);
    swap_reads_settle(seen_cycle);
    return m.errors - before;
}

static void swap_finish_check(void);

void zqm_swap_write(unsigned long long accept_cycle)
{
    ensure_ready();
    /* The bound check of the earlier request needs every point up to its
       response, so it is dropped when some are still to come. */
    if (m.cand_check && m.cand_known) {
        if (m.last_cycle >= m.req_response || m.seen >= m.req_response)
            swap_finish_check();
        m.cand_check = 0;
    }
    m.window = 1;
    m.win_accept = accept_cycle;
    m.log_count = 0;
    m.cand_check = 1;
    m.cand_known = 0;
    m.cand_count = 0;
    m.cand_base = swap_candidate();
}

static int swap_rule(uint16_t round)
{
    if (m.pending && diff16(round, m.r_swap) >= 0)
        return !m.active;
    return m.active;
}

static void swap_finish_check(void)
{
    if (!m.cand_check || !m.cand_known)
        return;
    m.cand_check = 0;
    if (m.r_swap == m.cand_base)
        return;
    for (int k = 0; k < m.cand_count; k++)
        if (m.cands[k].cycle <= m.req_response && m.cands[k].candidate == m.r_swap)
            return;
    error("R_SWAP %u outside the allowed values (%u before the write, %d points up to the "
          "response)",
          m.r_swap, m.cand_base, m.cand_count);
}

int zqm_swap_requested(unsigned int r_swap, unsigned long long accept_cycle,
                       unsigned long long response_cycle)
{
    ensure_ready();
    int before = m.errors;
    if (!m.window || m.win_accept != accept_cycle) {
        zqm_swap_write(accept_cycle);
        error("zqm_swap_requested without zqm_swap_write at cycle %llu", accept_cycle);
    }
    /* the earlier swap had completed when this request found none pending */
    if (m.pending)
        swap_complete(m.req_accept + 1, response_cycle);
    swap_reads_settle(m.seen);
    m.read_count = 0;
    uint16_t r_swap_prev = m.r_swap;
    uint64_t response_prev = m.req_response;
    m.window = 0;
    m.pending = 1;
    m.r_swap = (uint16_t)r_swap;
    m.req_accept = accept_cycle;
    m.req_response = response_cycle;
    m.requests++;
    m.cnt_hi[ZQM_CNT_SWAPS]++;
    m.cand_known = 1;
    int old = m.active;
    m.prev_valid = m.req_valid;
    m.prev_old = m.req_old;
    m.prev_r_swap = r_swap_prev;
    m.prev_response = response_prev;
    m.req_valid = 1;
    m.req_old = old;
    m.base_reached = 0;
    base_moved(0, 0);

    /* no round opened at the request: completes at once */
    int immediate = !m.newest_valid && m.r_swap == h_def();
    m.req_immediate = immediate;

    /* points that used a bank before R_swap was known */
    for (int k = 0; k < m.log_count; k++) {
        swap_log_t *e = &m.log[k];
        int rule = diff16(e->round, m.r_swap) >= 0 || immediate ? !old : old;
        int ok = e->bank == rule || (e->cycle <= response_cycle && e->bank == old) ||
                 (!e->joins && e->bank == !old);
        if (!ok)
            error("shot at cycle %llu round %u used bank %d across the swap (R_swap %u)",
                  (unsigned long long)e->cycle, e->round, e->bank, m.r_swap);
        if (e->swap_late && (e->bank != old || diff16(e->round, m.r_swap) >= 0))
            error("shot at cycle %llu round %u swap-late on bank %d (R_swap %u)",
                  (unsigned long long)e->cycle, e->round, e->bank, m.r_swap);
    }
    m.log_count = 0;
    if (m.last_cycle > response_cycle)
        swap_finish_check();
    /* at once, or by X + 1 when a classified record takes or reads the old bank
       in the cycle of the request's effect */
    if (immediate)
        swap_complete(accept_cycle + 6, umax(accept_cycle + 6, response_cycle + 3));
    return m.errors - before;
}

int zqm_swap_refused(void)
{
    ensure_ready();
    int before = m.errors;
    for (int k = 0; k < m.log_count; k++)
        if (!((m.log[k].mask >> m.log[k].bank) & 1))
            error("shot at cycle %llu used bank %d after a refused swap",
                  (unsigned long long)m.log[k].cycle, m.log[k].bank);
    m.window = 0;
    m.log_count = 0;
    m.cand_check = 0;
    swap_read_note(m.win_accept);
    return m.errors - before;
}

/* Outcomes of a record of a round below R_swap while the last request is
   pending. It takes its bank in cycle t + BASE_VIEW: the old bank before X,
   swap-late (old bank reported, not classified) from X through the
   completion, and the new bank after the completion. */
enum { OUT_OLD = 1, OUT_SWAP_LATE = 2, OUT_NEW = 4 };

/* A record below R_swap is LATE once the window base has reached R_swap, or
   OUT_OF_RANGE after a resynchronisation of half the round range or more. */
static int may_be_swap_late(int status)
{
    return status == ZQM_ST_LATE || status == ZQM_ST_UNMAPPED || status == ZQM_ST_OUT_OF_RANGE;
}

static int below_outcomes(uint64_t t, int status)
{
    uint64_t x_lo, x_hi;
    swap_x(&x_lo, &x_hi);
    uint64_t d = t + BASE_VIEW;
    int out = 0;
    if (d < x_hi)
        out |= OUT_OLD;
    if (may_be_swap_late(status) && d >= x_lo && d <= uadd(x_hi, 1))
        out |= OUT_SWAP_LATE;
    if (d >= uadd(x_lo, 1))
        out |= OUT_NEW;
    return out;
}

/* A request that finds no round opened is completed here at once. The block
   completes it by X + 1 instead when a classified record takes or reads the
   old bank in the cycle of its effect, so a record below R_swap that takes
   its bank up to X + 1 may still find it pending. */
static int immediate_held(uint64_t t, uint16_t round)
{
    return m.req_valid && m.req_immediate && !m.pending && t + BASE_VIEW > m.req_accept &&
           diff16(round, m.r_swap) < 0 && t + BASE_VIEW <= uadd(m.req_response, 2);
}

/* bank mask allowed for a record; *late gets the swap-late choices (bit 0
   classified allowed, bit 1 swap-late allowed) */
static int bank_allowed(uint64_t t, uint16_t round, int joins, int status, int *late)
{
    *late = 1;
    /* Accepted before the last request: the request before it decides. A
       record that takes its bank after the request may still be swap-late. */
    int before = 0;
    if (m.req_valid && t < m.req_accept) {
        if (!m.prev_valid) {
            before = 1 << m.req_old;
        } else {
            int old = m.prev_old;
            before = 1 << (diff16(round, m.prev_r_swap) >= 0 ? !old : old);
            if (t <= m.prev_response)
                before |= 1 << old;
            if (!joins)
                before |= 1 << !old;
        }
        if ((!m.pending && !immediate_held(t, round)) || t + BASE_VIEW <= m.req_accept)
            return before;
    }
    if (!m.pending && immediate_held(t, round)) {
        int out = below_outcomes(t, status);
        int late_mask = out & (OUT_OLD | OUT_SWAP_LATE) ? 1 << m.req_old : 0;
        *late = (out & OUT_OLD ? 1 : 0) | (out & OUT_SWAP_LATE ? 2 : 0);
        return late_mask | 1 << m.active | before;
    }
    /* A swap completed at once still leaves the old bank to every record that
       takes its bank before the request takes effect, which can be as late as
       the write response. */
    if (!m.pending) {
        if (m.req_valid && m.req_immediate && t + BASE_VIEW > m.req_accept &&
            t <= m.req_response)
            return 1 << m.active | 1 << m.req_old;
        return 1 << m.active;
    }
    int old = m.active;
    int mask = 1 << swap_rule(round);
    if (swap_rule(round) == old) {
        int out = below_outcomes(t, status);
        mask = (out & (OUT_OLD | OUT_SWAP_LATE) ? 1 << old : 0) | (out & OUT_NEW ? 1 << !old : 0);
        *late = (out & OUT_OLD ? 1 : 0) | (out & OUT_SWAP_LATE ? 2 : 0);
    }
    if (t <= m.req_response) {
        mask |= 1 << old;
        *late |= 1;
    }
    return mask | before;
}

/* The swap has surely completed, by X + 1, for a record that takes its bank
   after that. */
static void swap_advance(uint64_t t)
{
    if (m.cand_check && m.cand_known && t > m.req_response)
        swap_finish_check();
    uint64_t x_lo, x_hi;
    if (m.pending && t > m.req_response) {
        swap_x(&x_lo, &x_hi);
        if (x_hi != NEVER && t + BASE_VIEW >= x_hi + 2)
            swap_complete(m.req_accept + 1, x_hi + 2);
    }
}

/* TAGGER SCENARIOS */
typedef struct {
    int status;
    int h_steps;      /* rounds taken as handed over beyond the definite base */
    int round_closed; /* the entry's round taken as closed by its timer */
} scenario_t;

static int eval(int ch, uint16_t round, int final_bit, int h_steps, int round_closed)
{
    uint16_t h = (uint16_t)(h_def() + h_steps);
    int d = diff16(round, h);
    if (d < 0)
        return ZQM_ST_LATE;
    if (d >= 32)
        return ZQM_ST_OUT_OF_RANGE;
    int data = map_role(ch);
    if (diff16(round, m.next_open) >= 0) {
        if (data && !final_bit)
            return ZQM_ST_EXTRA;
        return ZQM_ST_NORMAL;
    }
    int k = held_find(round);
    if (k < 0)
        return ZQM_ST_LATE;
    round_rec_t *rd = m.held[k];
    if (rd->state == ROUND_CLOSED || round_closed)
        return rd->arrived[ch] ? ZQM_ST_DUPLICATE : ZQM_ST_LATE;
    int kind = rd->kind == KIND_UNSET ? final_bit : rd->kind;
    if (kind == KIND_REGULAR && data)
        return ZQM_ST_EXTRA;
    if (rd->arrived[ch])
        return ZQM_ST_DUPLICATE;
    return ZQM_ST_NORMAL;
}

static int scenarios(uint64_t t, int ch, uint16_t round, int final_bit, scenario_t *out)
{
    int n = 0;
    int max_steps = h_pos_count(t);
    int k = held_find(round);
    int timer = k >= 0 && m.held[k]->state == ROUND_OPEN && timer_started(m.held[k], t);
    for (int steps = 0; steps <= max_steps; steps++) {
        for (int closed = 0; closed <= timer; closed++) {
            /* handing the entry's round over needs it closed */
            if (k >= 0 && steps > k && timer && !closed)
                continue;
            out[n].status = eval(ch, round, final_bit, steps, closed);
            out[n].h_steps = steps;
            out[n].round_closed = closed;
            n++;
        }
    }
    return n;
}

/* Rounds from the head of the queue to the newest opened, skipped ranges included, and those
   of the items seen to leave from cycle since on. The model takes points at their feedback
   records, after the frames of that time, so these rounds may still have been in the block. */
static long long rounds_in_flight(uint64_t since)
{
    long long n = 0;
    for (int k = 0; k < LEFT_MAX; k++)
        if (m.left_rounds[k] && m.left_cycle[k] >= since)
            n += m.left_rounds[k];
    for (int k = m.item_head; k < m.item_tail; k++) {
        const item_t *it = &m.items[k];
        if (it->type == ITEM_ROUND)
            n++;
        else if (it->type == ITEM_SKIP)
            n += diff16(it->last, it->first) + 1;
    }
    return n;
}

static void resync(uint64_t t, uint16_t last)
{
    /* held rounds handed over by t + RESYNC_BASE stay, the later ones are abandoned */
    int sure = hand_count(t + RESYNC_BASE, 1);
    if (sure)
        held_pop(sure, t + RESYNC_BASE);
    int maybe = hand_count(t + RESYNC_BASE, 0);
    uint16_t first_skip = maybe < m.held_count ? m.held[maybe]->number : m.next_open;

    /* timeout erasures count at handover, so abandoned rounds never count them */
    for (int k = maybe; k < m.held_count; k++) {
        round_rec_t *rd = m.held[k];
        if (rd->state == ROUND_CLOSED) {
            m.cnt_lo[ZQM_CNT_TIMEOUT] -= rd->count - rd->arrived_count;
            m.cnt_hi[ZQM_CNT_TIMEOUT] -= rd->count - rd->arrived_count;
        }
    }

    /* rounds that may have been handed over stay, flagged */
    uint64_t hand_lo = m.last_hand_lo;
    for (int k = 0; k < maybe; k++) {
        round_rec_t *rd = m.held[k];
        if (rd->state == ROUND_CLOSED)
            m.cnt_lo[ZQM_CNT_TIMEOUT] -= rd->count - rd->arrived_count;
        else {
            /* timer may or may not have fired: timeout count uncertain */
            long long missing = expected_size(rd->kind == KIND_UNSET ? KIND_REGULAR : rd->kind) -
                                rd->arrived_count;
            close_round(rd, t + RESYNC_BASE - HAND_DELAY);
            m.cnt_lo[ZQM_CNT_TIMEOUT] -= missing;
        }
        rd->maybe_skipped = 1;
        uint64_t cl, ch;
        close_range(rd, NEVER, &cl, &ch);
        hand_lo = umax(cl + HAND_DELAY, hand_lo + 1);
        rd->handed = 1;
        rd->hand_lo = hand_lo;
        rd->hand_hi = umax(t + RESYNC_BASE, hand_lo);
        log_event(ZQM_CNT_TIMEOUT, rd->hand_lo, rd->hand_hi, 0, rd->count - rd->arrived_count);
    }

    /* records of abandoned rounds that may still be on their way */
    int kept = 0;
    for (int n = 0; n < m.abandoned_count; n++)
        if (m.abandoned[n] + RECORD_REACH >= t)
            m.abandoned[kept++] = m.abandoned[n];
    m.abandoned_count = kept;
    for (int k = maybe; k < m.held_count; k++)
        for (int ch = 0; ch < ZQM_CHANNELS; ch++)
            if (m.held[k]->arrived[ch] && m.held[k]->arrival_time[ch] + RECORD_REACH >= t &&
                m.abandoned_count < ABANDONED_MAX)
                m.abandoned[m.abandoned_count++] = m.held[k]->arrival_time[ch];

    /* abandoned rounds leave the item queue; their records reach the slots ahead of the
       delayed skip */
    int abandon = m.held_count - maybe;
    for (int k = 0; k < abandon; k++) {
        m.item_tail--;
        free(m.items[m.item_tail].rd);
    }

    item_t skip = {ITEM_SKIP, first_skip, last, 0, t + RESYNC_SKIP + WAIT_DELAY};
    item_push(skip);

    /* With 2^16 or more rounds in flight the kept range no longer holds every abandoned
       round, so a record still on its way may be discarded. The queue counts rounds the
       block may already have emitted, which only widens the bound. */
    if (rounds_in_flight(t > RECORD_REACH ? t - RECORD_REACH : 0) + KEPT_BEYOND >= 65536) {
        for (int n = 0; n < m.abandoned_count; n++) {
            m.cnt_hi[ZQM_CNT_DISCARDED]++;
            log_event(ZQM_CNT_DISCARDED, m.abandoned[n], m.abandoned[n], 0, 1);
        }
        m.abandoned_count = 0;
    }
    long long skipped = diff16(last, first_skip) + 1;
    m.cnt_lo[ZQM_CNT_SKIPPED_ROUNDS] += skipped;
    m.cnt_hi[ZQM_CNT_SKIPPED_ROUNDS] += skipped + maybe;
    count(ZQM_CNT_RESYNC, 1);
    log_event(ZQM_CNT_SKIPPED_ROUNDS, t, t, skipped, skipped + maybe);
    log_event(ZQM_CNT_RESYNC, t, t, 1, 1);

    m.held_count = 0;
    m.next_open = (uint16_t)(last + 1);
    m.newest = last;
    m.newest_valid = 1;
    m.last_hand_lo = m.last_hand_hi = t + RESYNC_SKIP;
    m.oor_armed = 0;
    base_moved(t + RESYNC_BASE, t + RESYNC_BASE);
}

static void open_rounds(uint64_t t, uint16_t round)
{
    while (diff16(round, m.next_open) >= 0) {
        round_rec_t *rd = (round_rec_t *)calloc(1, sizeof(round_rec_t));
        rd->number = m.next_open;
        rd->state = ROUND_OPEN;
        rd->kind = KIND_UNSET;
        rd->open_time = t;
        rd->seen_open = t;
        rd->handed = 0;
        if (m.held_count == HELD_MAX) {
            error("model: more than %d rounds held", HELD_MAX);
            free(rd);
            return;
        }
        m.held[m.held_count++] = rd;
        item_t it = {ITEM_ROUND, rd->number, rd->number, rd, 0};
        item_push(it);
        m.newest = m.next_open;
        m.newest_valid = 1;
        m.next_open++;
    }
}

/* POINTS */
void zqm_dut_erasure(int erasure)
{
    ensure_ready();
    m.dut_erasure = erasure;
}

static int param_words(int bank, int ch, unsigned int *words)
{
    if (!params_ready(bank, ch)) {
        if (!m.warned[bank][ch]) {
            m.warned[bank][ch] = 1;
            error("channel %d classified with unwritten parameters in bank %d", ch, bank);
        }
        memset(words, 0, ZQM_WORDS * sizeof(unsigned int));
        return 0;
    }
    memcpy(words, m.bank[bank][ch], ZQM_WORDS * sizeof(unsigned int));
    return 1;
}

int zqm_point(unsigned long long cycle, unsigned long long tdata, int dut_status,
              int dut_bank, int *status, int *llr, int *hard, int *leak, int *erasure,
              int *qubit, unsigned int *shot, int *bank_mask, int *ambiguous)
{
    ensure_ready();
    int before = m.errors;
    uint64_t t = cycle;
    int i = (int)(int16_t)(tdata & 0xffff);
    int q = (int)(int16_t)((tdata >> 16) & 0xffff);
    int ch = (int)((tdata >> 32) & 0xff);
    uint16_t round = (uint16_t)((tdata >> 40) & 0xffff);
    int final_bit = (int)((tdata >> 56) & 1);

    if (t < m.last_cycle)
        error("points out of acceptance order (cycle %llu after %llu)", cycle,
              (unsigned long long)m.last_cycle);
    m.last_cycle = t;
    swap_reads_settle(t ? t - 1 : 0);
    *shot = m.shot++;
    *qubit = (int)(m.map[ch] & 0xff);
    advance(t);
    swap_advance(t);

    int st;
    int several = 0;
    int joins = 0;
    if (!map_enabled(ch)) {
        st = ZQM_ST_UNMAPPED;
        if (dut_status >= 0 && dut_status != st)
            error("cycle %llu channel %d round %u: status %d, expected UNMAPPED", cycle, ch,
                  round, dut_status);
    } else {
        scenario_t sc[2 * (HELD_MAX + 1)] = {{0, 0, 0}};
        int n = scenarios(t, ch, round, final_bit, sc);
        int pick = -1;
        for (int k = 0; k < n; k++) {
            if (sc[k].status != sc[0].status)
                several = 1;
            if (pick < 0 && sc[k].status == dut_status)
                pick = k;
        }
        if (pick < 0 && dut_status < 0) {
            pick = 0;
        } else if (pick < 0) {
            pick = 0;
            char allowed[64] = "";
            for (int k = 0; k < n; k++)
                if (!strchr(allowed, '0' + sc[k].status)) {
                    size_t len = strlen(allowed);
                    allowed[len] = (char)('0' + sc[k].status);
                    allowed[len + 1] = 0;
                }
            error("cycle %llu channel %d round %u: status %d, allowed %s (window base %u, "
                  "next round %u)",
                  cycle, ch, round, dut_status, allowed, h_def(), m.next_open);
        }
        scenario_t s = sc[pick];
        st = s.status;

        /* what the chosen outcome tells about the window */
        if (s.h_steps)
            held_pop(s.h_steps, t + BASE_VIEW);
        int k = held_find(round);
        if (k >= 0 && m.held[k]->state == ROUND_OPEN) {
            if (s.round_closed)
                close_round(m.held[k], t - 1);
            else if (st == ZQM_ST_NORMAL || st == ZQM_ST_EXTRA || st == ZQM_ST_DUPLICATE)
                m.held[k]->seen_open = t;
        }

        /* opening and force-close */
        if (st != ZQM_ST_LATE && st != ZQM_ST_OUT_OF_RANGE) {
            joins = 1;
            open_rounds(t, round);
            for (int j = 0; j < m.held_count; j++)
                if (m.held[j]->state == ROUND_OPEN && diff16(round, m.held[j]->number) >= 16)
                    close_round_by_entry(m.held[j], t, 0);
            k = held_find(round);
            if (k >= 0 && m.held[k]->state == ROUND_OPEN && m.held[k]->kind == KIND_UNSET)
                m.held[k]->kind = final_bit ? KIND_FINAL : KIND_REGULAR;
        }

        /* resynchronisation */
        if (st == ZQM_ST_OUT_OF_RANGE) {
            int step = diff16(round, m.oor_round);
            if (m.oor_armed && (step == 0 || step == 1)) {
                resync(t, round);
            } else {
                m.oor_armed = 1;
                m.oor_round = round;
            }
        } else {
            m.oor_armed = 0;
        }
    }

    /* bank and classification */
    int late = 1;
    int base_mask = bank_allowed(t, round, joins, st, &late);
    int in_window = m.window && t >= m.win_accept;
    int mask = in_window ? 3 : base_mask;
    if (in_window && may_be_swap_late(st))
        late = 3;
    if (mask != 1 && mask != 2)
        several = 1;
    if (dut_bank < 0)
        dut_bank = (mask >> m.active) & 1 ? m.active : !m.active;
    int bank = (mask >> (dut_bank & 1)) & 1 ? (dut_bank & 1) : (mask & 1 ? 0 : 1);
    if (!((mask >> (dut_bank & 1)) & 1) || dut_bank > 1)
        error("cycle %llu channel %d round %u: bank %d, allowed mask %d", cycle, ch, round,
              dut_bank, mask);
    /* Keep the old bank for the swap-late test, because the completion below
       flips the active bank. */
    int old = m.active;
    if (m.pending && !joins && t > m.req_response && swap_rule(round) == m.active &&
        bank == !m.active) {
        /* the block shows the swap completed */
        swap_complete(m.req_accept + 1, swap_shown());
    }

    /* swap-late: a LATE, UNMAPPED or OUT_OF_RANGE record on the old bank that reads none */
    int swap_late = 0;
    int late_bank = !in_window && immediate_held(t, round) ? m.req_old : old;
    if (bank != late_bank || !classifies(st))
        late = 1;
    if (late == 2)
        swap_late = 1;
    else if (late == 3)
        swap_late = m.dut_erasure > 0 && classifies(st);
    if (m.dut_erasure >= 0 && classifies(st) && m.dut_erasure != swap_late)
        error("cycle %llu channel %d round %u: %s, the swap rule gives %s", cycle, ch, round,
              m.dut_erasure ? "not classified" : "classified",
              swap_late ? "a swap-late record" : "a classified record");
    m.dut_erasure = -1;
    if (swap_late)
        several |= late == 3;
    int classified = classifies(st) && !swap_late;
    if (in_window && m.log_count < SWAP_LOG_MAX) {
        swap_log_t e = {t, round, st, dut_bank & 1, joins, base_mask, swap_late};
        m.log[m.log_count++] = e;
    }
    int value = 0, leaked = 0;
    if (classified) {
        unsigned int words[ZQM_WORDS];
        if (param_words(bank, ch, words))
            value = zqm_classify(words, i, q, &leaked);
    }
    *status = st;
    *llr = value;
    *hard = value < 0;
    *leak = leaked;
    *erasure = !classified;
    *bank_mask = mask;
    *ambiguous = several;

    /* record into its round */
    if (st == ZQM_ST_NORMAL) {
        int k = held_find(round);
        round_rec_t *rd = k >= 0 ? m.held[k] : 0;
        if (!rd) {
            error("model: NORMAL record for round %u, which is not held", round);
            return m.errors - before;
        }
        rd->arrived[ch] = 1;
        rd->value[ch] = (int8_t)value;
        rd->leak[ch] = (uint8_t)leaked;
        rd->arrival_time[ch] = t;
        rd->arrived_count++;
        if (rd->arrived_count >= expected_size(rd->kind))
            close_round_by_entry(rd, t, 1);
    }

    /* counters */
    static const int status_counter[7] = {-1, ZQM_CNT_DUPLICATE, ZQM_CNT_LATE,
                                          ZQM_CNT_OUT_OF_RANGE, ZQM_CNT_UNMAPPED,
                                          ZQM_CNT_EXTRA, ZQM_CNT_OVERRUN};
    if (st > 0 && st < 7) {
        count(status_counter[st], 1);
        log_event(status_counter[st], t, t, 1, 1);
    }
    if (classified && leaked) {
        count(ZQM_CNT_LEAK, 1);
        log_event(ZQM_CNT_LEAK, t, t, 1, 1);
    }

    /* R_swap candidates */
    if (m.cand_check) {
        if (t < m.win_accept) {
            m.cand_base = swap_candidate();
        } else if (!m.cand_known || t <= m.req_response) {
            if (m.cand_count < SWAP_LOG_MAX) {
                swap_cand_t c = {t, swap_candidate()};
                m.cands[m.cand_count++] = c;
            }
        } else {
            swap_finish_check();
        }
    }

    /* DEPTH rule checks waiting for these points */
    if (t > dq.seen)
        dq.seen = t;
    if (dq.chk_count)
        depth_settle(0);
    return m.errors - before;
}

/* RESTART */
void zqm_restart(void)
{
    ensure_ready();
    for (int k = 0; k < m.held_count; k++) {
        round_rec_t *rd = m.held[k];
        if (rd->state == ROUND_OPEN) {
            if (m.now_valid && m.now < rd->open_time + m.timeout)
                error("restart while round %u was open", rd->number);
            close_round(rd, m.now_valid ? m.now : m.last_cycle);
        }
    }
    m.held_count = 0;
    item_t marker = {ITEM_EPOCH, m.round_start, m.round_start, 0, 0};
    item_push(marker);
    m.shot = 0;
    m.next_open = m.round_start;
    m.newest_valid = 0;
    m.oor_armed = 0;
    m.abandoned_count = 0;
    if (m.pending)
        swap_complete(m.req_accept + 1, NEVER);
    m.req_valid = 0;
    m.prev_valid = 0;
    m.read_count = 0;
}

void zqm_cycle(unsigned long long cycle)
{
    ensure_ready();
    m.now = cycle;
    m.now_valid = 1;
}

/* FRAMES */
static void apply_epochs(void)
{
    item_t *it;
    while ((it = item_front()) && it->type == ITEM_EPOCH) {
        depth_epoch();
        m.next_emit = it->first;
        for (int p = 0; p < 512; p++)
            m.prev_erased[p] = 1;
        item_pop();
    }
}

static long long gap_count(long long rounds)
{
    return rounds < GAP_COUNT_MAX ? rounds : GAP_COUNT_MAX;
}

/* a round leaving the block: closed now if the model still had it open */
static int round_ready(round_rec_t *rd)
{
    int k = held_find(rd->number);
    if (rd->state == ROUND_OPEN) {
        uint64_t now = m.now_valid ? m.now : m.last_cycle;
        if (m.now_valid && now < rd->open_time + m.timeout)
            return error("round %u left the block %llu cycles after opening, before TIMEOUT",
                         rd->number, (unsigned long long)(now - rd->open_time));
        close_round(rd, umax(rd->seen_open, now - HAND_DELAY));
    }
    if (k >= 0)
        held_pop(k + 1, m.now_valid ? m.now : m.last_cycle);
    return 0;
}

/* entries of a round's frame from its measurements and the stored prev values */
static void frame_entries(const round_rec_t *rd, uint16_t *expected, int update_prev)
{
    memset(expected, 0, 520 * sizeof(uint16_t));
    for (int p = 0; p < rd->count; p++) {
        uint16_t cur = rd->entry[p];
        if (p >= rd->checks) {
            expected[p] = cur;
            continue;
        }
        int cur_erased = (cur >> 8) & 1, cur_leak = (cur >> 9) & 1;
        expected[p] = (uint16_t)zqm_detector_entry((int8_t)(cur & 0xff), cur_erased, cur_leak,
                                                   m.prev_value[p], m.prev_erased[p]);
        if (update_prev) {
            m.prev_value[p] = cur_erased ? 0 : (int8_t)(cur & 0xff);
            m.prev_erased[p] = (uint8_t)cur_erased;
        }
    }
    if (update_prev && rd->kind == KIND_FINAL)
        for (int p = 0; p < 512; p++)
            m.prev_erased[p] = 1;
}

static void check_detector_frame(int kind, int entries, uint16_t round)
{
    apply_epochs();
    item_t *it = item_front();
    if (!it || it->type != ITEM_ROUND || it->first != round) {
        error("frame for round %u, expected %s %u", round,
              !it ? "nothing, next round" : it->type == ITEM_SKIP ? "gap frame from" : "round",
              it ? it->first : m.next_emit);
        return;
    }
    round_rec_t *rd = it->rd;
    if (round_ready(rd))
        return;
    if (kind != rd->kind)
        error("round %u: frame kind %d, expected %d", round, kind, rd->kind);
    if (entries != rd->count)
        error("round %u: frame of %d entries, expected %d", round, entries, rd->count);
    int beats_expected = (rd->count + 2 + 3) / 4;
    if (m.beat_count != beats_expected)
        error("round %u: frame of %d beats, expected %d", round, m.beat_count, beats_expected);

    uint16_t expected[520];
    frame_entries(rd, expected, 1);

    int bad = 0;
    for (int b = 0; b < m.beat_count && b < beats_expected; b++) {
        for (int slot = 0; slot < 4; slot++) {
            if (b == 0 && slot < 2)
                continue;
            int p = 4 * b + slot - 2;
            uint16_t got = (uint16_t)(m.beats[b] >> (16 * slot));
            uint16_t want = p < rd->count ? expected[p] : 0;
            if (got != want && bad++ < 4)
                error("round %u entry %d: 0x%04x, expected 0x%04x", round, p, got, want);
        }
    }
    m.next_emit = (uint16_t)(round + 1);
    depth_emitted(rd, m.beat_count);
    item_pop();
    count(ZQM_CNT_FRAMES, 1);
}

/* Items a gap frame covers, always whole ones: the first end at an item
   boundary that matches its last round and its count, else the first that
   matches its last round. Returns the number of items (0 when no item ends at
   the last round) and their rounds. */
static int gap_items(uint16_t first, uint16_t last, long long field, long long *rounds)
{
    int pick = 0;
    long long total = 0;
    uint16_t next = first;
    *rounds = 0;
    for (int k = m.item_head; k < m.item_tail; k++) {
        item_t *it = &m.items[k];
        if (it->type == ITEM_EPOCH || it->first != next)
            break;
        int len = it->type == ITEM_ROUND ? 1 : diff16(it->last, it->first) + 1;
        total += len;
        next = (uint16_t)(next + len);
        if ((uint16_t)(next - 1) != last)
            continue;
        if (!pick || gap_count(total) == field) {
            pick = k - m.item_head + 1;
            *rounds = total;
        }
        if (gap_count(total) == field || (field < GAP_COUNT_MAX && total >= field))
            break;
    }
    return pick;
}

static void check_gap_frame(uint16_t first, uint16_t last, uint64_t beat0)
{
    apply_epochs();
    long long field = (long long)((beat0 >> 48) & 0xffff);
    if (m.beat_count != 1)
        error("gap frame of %d beats", m.beat_count);
    item_t *it = item_front();
    if (!it || it->type == ITEM_EPOCH || it->first != first) {
        error("gap frame from round %u, expected the next round %u", first,
              it && it->type != ITEM_EPOCH ? it->first : m.next_emit);
        return;
    }
    long long rounds;
    int items = gap_items(first, last, field, &rounds);
    if (!items) {
        error("gap frame %u..%u (count %lld) does not end where a dropped round or a skipped "
              "range ends",
              first, last, field);
        return;
    }
    if (field != gap_count(rounds))
        error("gap frame %u..%u: count %lld, expected %lld (%lld rounds)", first, last, field,
              gap_count(rounds), rounds);

    depth_gap_begin();
    for (int k = 0; k < items; k++) {
        it = item_front();
        if (it->type == ITEM_ROUND) {
            if (round_ready(it->rd))
                return;
            /* a maybe-skipped round counts as dropped when it was not skipped */
            if (it->rd->maybe_skipped)
                m.cnt_hi[ZQM_CNT_DROPPED_ROUNDS]++;
            else
                count(ZQM_CNT_DROPPED_ROUNDS, 1);
        }
        depth_gap_item(it);
        item_pop();
    }
    depth_gap_end();
    for (int p = 0; p < 512; p++)
        m.prev_erased[p] = 1;
    m.next_emit = (uint16_t)(last + 1);
    count(ZQM_CNT_GAP_FRAMES, 1);
}

int zqm_beat(unsigned long long tdata, int tlast)
{
    ensure_ready();
    int before = m.errors;
    depth_beat(m.beat_count == 0);
    if (m.beat_count < (int)(sizeof(m.beats) / sizeof(m.beats[0])))
        m.beats[m.beat_count] = tdata;
    m.beat_count++;
    if (m.beat_count > 130 && !tlast) {
        error("frame longer than 130 beats without tlast");
        m.beat_count = 0;
        return m.errors - before;
    }
    if (!tlast)
        return 0;

    uint64_t b0 = m.beats[0];
    int kind = (int)(b0 & 3);
    int n = (int)((b0 >> 2) & 0x1ff);
    uint16_t round = (uint16_t)(b0 >> 16);
    if ((b0 >> 11) & 0x1f)
        error("frame header reserved bits set: 0x%08x", (unsigned int)b0);
    if (kind == 2) {
        if (n != 0)
            error("gap frame with count %d", n);
        check_gap_frame(round, (uint16_t)(b0 >> 32), b0);
    } else if (kind == 0 || kind == 1) {
        check_detector_frame(kind, n, round);
    } else {
        error("frame kind 3 (round %u)", round);
    }
    m.beat_count = 0;
    return m.errors - before;
}

int zqm_expected_frame(void)
{
    ensure_ready();
    apply_epochs();
    item_t *it = item_front();
    m.expected_beats = 0;
    if (!it)
        return 0;
    if (it->type == ITEM_SKIP) {
        m.expected[0] = zqm_gap_beat(it->first, it->last, diff16(it->last, it->first) + 1);
        m.expected_beats = 1;
        return 1;
    }
    round_rec_t *rd = it->rd;
    if (rd->state == ROUND_OPEN && m.now_valid &&
        m.now > rd->open_time + m.timeout + TIMER_SPREAD + EXPECT_MARGIN)
        round_ready(rd);
    if (rd->state != ROUND_CLOSED)
        return 0;
    uint16_t entries[520];
    frame_entries(rd, entries, 0);
    int beats = (rd->count + 2 + 3) / 4;
    for (int b = 0; b < beats; b++) {
        uint64_t beat = 0;
        for (int slot = 0; slot < 4; slot++) {
            int p = 4 * b + slot - 2;
            if (p >= 0 && p < rd->count)
                beat |= (uint64_t)entries[p] << (16 * slot);
        }
        if (b == 0)
            beat |= zqm_frame_header(rd->kind, rd->count, rd->number);
        m.expected[b] = beat;
    }
    m.expected_beats = beats;
    return beats;
}

unsigned long long zqm_expected_beat(int index)
{
    ensure_ready();
    if (index < 0 || index >= m.expected_beats)
        return 0;
    return m.expected[index];
}

int zqm_finish(void)
{
    ensure_ready();
    if (m.cand_check && m.cand_known)
        swap_finish_check();
    if (m.window)
        error("swap write without an outcome (zqm_swap_requested or zqm_swap_refused)");
    if (m.beat_count)
        error("%d beats of an unfinished frame", m.beat_count);
    swap_reads_settle(NEVER);
    /* a drained block has handed over every round, so a pending swap completed */
    if (m.pending)
        swap_complete(m.req_accept + 1, swap_shown());
    apply_epochs();
    item_t *it = item_front();
    if (it) {
        int rounds = 0;
        for (int k = m.item_head; k < m.item_tail; k++)
            if (m.items[k].type != ITEM_EPOCH)
                rounds += diff16(m.items[k].last, m.items[k].first) + 1;
        error("%d rounds never left the block, from round %u", rounds, it->first);
    }
    depth_settle(1);
    return m.errors;
}

/* COUNTERS */
long long zqm_expected_counter(int index)
{
    ensure_ready();
    if (index < 0 || index >= ZQM_COUNTERS || index == ZQM_CNT_REFUSED)
        return -1;
    if (m.cnt_lo[index] != m.cnt_hi[index])
        return -1;
    return m.cnt_lo[index] & 0xffffffffLL;
}

int zqm_counter_check(int index, unsigned int value)
{
    ensure_ready();
    if (index < 0 || index >= ZQM_COUNTERS)
        return error("counter index %d", index);
    if (index == ZQM_CNT_REFUSED)
        return 0;
    long long lo = m.cnt_lo[index], hi = m.cnt_hi[index];
    if (hi - lo >= (1LL << 32))
        return 0;
    unsigned long long offset = ((unsigned long long)value - (unsigned long long)lo) & 0xffffffffULL;
    if ((long long)offset <= hi - lo)
        return 0;
    if (lo == hi)
        return error("counter %d is %u, expected %lld", index, value, lo & 0xffffffffLL);
    return error("counter %d is %u, expected %lld to %lld", index, value, lo, hi);
}
