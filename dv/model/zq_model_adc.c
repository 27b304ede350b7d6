#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "zq_model.h"
#include "zq_model_adc.h"
#include "zq_model_fe.h"
#include "zq_model_int.h"

#define FL        ZQMA_FEEDLINES
#define TONES     ZQMA_TONES
#define CH        ZQMA_CHANNELS
#define TAPS      256
#define RING      16384 /* samples kept per feedline */
#define TRIGS     4096  /* trigger ring */
#define RECS      65536 /* record ring */
#define ITEMS     4096  /* handovers and skips ring */
#define PENDING   512   /* feedback records awaited per feedline */
#define QUEUE     64    /* model-side expander queue per feedline and class */
#define BUSY_RING 8192
#define HIST      256
#define ROUND_RING 256  /* rounds kept, far more than the 32 held */
#define WORLDS    64    /* outcomes of the timer's interval kept at once */
#define CHOICES   16    /* choices within one call */
#define MESSAGES  8     /* errors kept per call and outcome */
#define NEVER     UINT64_MAX

#define TAGGER_LATENCY 3
#define LANE_LATENCY   19
#define JOIN_LATENCY   1
#define HAND_DELAY     5
#define SWAP_SLACK     24 /* completion after the cycle the rule allows it */
#define READ_SLACK     8  /* a register read's sample cycle before its answer */
#define DISCARD_SLACK  48
#define QUEUE_ENTRIES  32
#define QUEUE_MERGE    32 /* records per merge FIFO */
#define ZQMA_SWAP_BOUND 1240 /* completion after the round condition holds */
#define SWAP_EFFECT    5  /* a SWAP write accepted in cycle A takes effect in A + 5 */
#define TIMER_SPREAD   24 /* a timer expires TIMEOUT to TIMEOUT + 24 cycles after opening */

#define EXP_WINDOW_DEPTH  2
#define EXP_OVERRUN_DEPTH 8
#define JOIN_OVERRUN_DEPTH 8    /* OVERRUN entries of a feedline granted and not yet in its lane */
#define MERGE_OVERRUN_LIMIT 24  /* lane occupancy below which an OVERRUN record may enter */
#define LANE_RING 64            /* cycles of lane entries kept */

enum { R_NONE, R_OPEN, R_CLOSED, R_HANDED, R_ABANDONED };
enum { ITEM_ROUND, ITEM_SKIP };
enum { CLS_WINDOW, CLS_OVERRUN };

typedef struct {
    int used;
    int f, lane, mask, round, final_bit, prepared;
    uint64_t acc, start, last_cycle;
    int overrun, far, bank_mask, bank;
    int wi[2][TONES], wq[2][TONES];
    int cls, next_tone, records;
    int use_mask; /* banks it holds busy, as decided at acceptance */
    int bank_open; /* the design chose the bank where the rules allowed both */
    int swap_late; /* below R_swap once the round condition holds: no window, not classified */
    int raises;    /* in range with an enabled tone: counts toward the highest round */
} trig_t;

typedef struct {
    int valid;
    int f, trig, tone, channel, qubit, round, prepared, final_bit;
    uint32_t shot;
    uint64_t ts, grant, fb;
    int status, erasure, in_frame, round_gen;
    int i[2], q[2], llr[2], leak[2];
    int bank_mask;
    int position; /* record p of its window */
    int swap_late;
    int seen;
} rec_t;

typedef struct {
    int state;
    int kind_known, final_bit;
    uint32_t arrived;
    int count;
    uint64_t opened;
    uint64_t expiry_lo, expiry_hi; /* the timer expires in one of these cycles, as far as seen */
    uint64_t close_lo, close_hi;   /* closing cycle once closed */
    uint64_t hand_lo, hand_hi;     /* handover cycle while held */
    uint64_t pin_lo, pin_hi;       /* handover bounds that a choice fixed */
    int by_timer; /* closed by its timer, whose expiry the design may take up to 24 cycles later */
    int soft;     /* its handover may come that much later too */
    int rec[CH]; /* record id at each frame position, -1 for none */
} round_t;

typedef struct {
    int type;
    uint16_t first, last;
    uint64_t cycle; /* handover or skip report */
    int final_bit;
    int rec[CH];
    int positions;
} item_t;

/* Stray lead entries of one feedline. The specification leaves the cycle of
 * a set and the place of a W1C clear among the lead entries open, so the
 * model keeps every state the ports still allow (a hypothesis) and drops
 * those that a read contradicts. Lead entries, reads and clears are kept as
 * events sorted by cycle and replayed from a base set of hypotheses, because
 * a clear reaches the model only at its response, after lead entries that it
 * may precede. */
#define OUT_OF_STEP_LEADS  16
#define OOS_CLEAR_WINDOW   8    /* lead entries this close to a clear's acceptance go either side */
#define OOS_READ_EARLIEST  2    /* a read accepted this many cycles after the 16th grant may show it */
#define OOS_READ_LATEST    8    /* and one accepted this many cycles after it must */
#define OOS_EVENTS         1024
#define OOS_HYPS           1024
#define OOS_TABLE          4096 /* hash slots for finding a state already kept */
#define OOS_KEEP           256  /* cycles of events kept for a late clear */

typedef struct {
    uint64_t may, must; /* reads accepted from may on can show the set, from must on do */
} oos_set_t;

/* compared with memcmp, so laid out without padding */
typedef struct {
    uint64_t last_grant, clear_a;
    oos_set_t old;   /* sets the clear erases, or every set outside a clear */
    oos_set_t fresh; /* sets counted after the clear, or kept by a set in its cycle */
    int count;
    int last_set; /* the last event was the lead entry that took the count to 16 */
    int clearing, count_open, count_done, bit_open, bit_done;
    int unused;
} oos_hyp_t;

enum { OOS_LEAD, OOS_READ, OOS_COUNT_OPEN, OOS_BIT_OPEN, OOS_BIT_CLOSE, OOS_COUNT_CLOSE, OOS_RESTART };

typedef struct {
    uint64_t key; /* 8 per cycle, so that kinds of one cycle keep their order */
    uint64_t seq;
    int kind;
    uint64_t t;
    int value;
    int checked, failed;
} oos_event_t;

typedef struct {
    oos_hyp_t base[OOS_HYPS];
    int base_n;
    oos_event_t ev[OOS_EVENTS];
    int ev_n;
    uint64_t seq;
    uint64_t clear_until; /* last key of the latest clear */
} stray_t;

typedef struct {
    /* firmware view */
    uint32_t map[CH];
    int decim[FL], boxcars[FL], align[FL];
    uint32_t freq[CH], phase[CH];
    int kernel_len[2][FL];
    int out_shift[2][CH];
    int taps_i[2][FL][TONES][TAPS];
    int taps_q[2][FL][TONES][TAPS];
    unsigned int params[2][CH][12];
    uint32_t param_known[2][CH];
    unsigned int staging[3];
    uint32_t timeout, depth;
    uint16_t round_start;
    int enabled;
    int check_count, data_count;

    /* epoch */
    int active, pending;
    uint16_t r_swap;
    int swap_window; /* a SWAP write accepted and not yet resolved */
    int swap_own;    /* the last SWAP write found no swap pending */
    int swap_early;    /* resolved at the response, the R_SWAP read still to come */
    uint16_t swap_early_r;
    uint64_t swap_a;
    uint64_t swap_effect; /* the cycle the last SWAP write taken takes effect in */
    int swap_effect_known;
    int swap_exact;    /* R_swap taken in the effect cycle */
    uint64_t swap_from; /* first cycle the completion may come in */
    uint64_t resync_e[4]; /* grants of the last resynchronisations' second entries */
    int resync_n;
    int swap_due;      /* the rule allows the completion from swap_due_at on */
    uint64_t swap_due_at;
    int swap_soft;     /* the round condition came from a handover that may come later */
    int swap_x_known;  /* first cycle after the request's effect with the round condition */
    uint64_t swap_x;
    uint64_t swap_done_at; /* completion cycle of the last swap, by the exact rule */
    int swap_done_known;
    long long swap_lag; /* latest completion seen after swap_due_at */
    /* bank use in flight: records yet to enter a lane and windows, per bank */
    uint64_t bank_until[2];
    int bank_ovr[2];
    uint64_t bank_acc[2];
    int bank_acc_valid[2];
    int highest_valid;
    uint16_t highest;
    uint64_t hh_cycle[HIST];
    int hh_value[HIST];
    int hh_n;

    /* front end */
    uint64_t end[FL];

    /* triggers and expander */
    trig_t trig[TRIGS];
    int trig_next;
    int queue[FL][2][QUEUE];
    int q_head[FL][2], q_len[FL][2];
    int room[FL]; /* a trigger may be accepted in the cycle stepped to */
    int pointer[2];

    /* tagger */
    uint64_t now;
    int stepped;
    uint32_t shots;
    int gen;
    uint16_t h, next_open;
    uint64_t hist_cycle[HIST]; /* earliest cycle of each change of the window base */
    uint64_t hist_hi[HIST];    /* and its latest */
    uint16_t hist_value[HIST];
    uint8_t hist_soft[HIST];
    int hist_n;
    uint16_t h_base; /* value before the oldest change kept */
    uint64_t p_sched, p_sched_hi;
    int p_hist; /* the change of the last handover, -1 after a skip report */
    int p_soft;
    int old_rules; /* resynchronisation and swap rules of the design before the current ones */
    int oor_armed;
    uint16_t oor_y1;
    int group_pending[FL]; /* pending out-of-range lead entry of each feedline */
    uint16_t group_y1[FL];
    stray_t stray[FL];
    int timer_delay;
    round_t *rounds;

    /* records */
    rec_t *recs;
    int rec_next;
    int pend[FL][PENDING];
    int pend_n[FL];
    int ovr[FL][PENDING];
    int ovr_head[FL], ovr_n[FL];
    uint64_t busy_tag[FL][BUSY_RING];

    /* lanes and merge */
    uint64_t lane_tag[FL][LANE_RING]; /* cycles in which a record entered the lane */
    long long lane_in[FL];            /* records that entered the lane before the cycle stepped to */
    long long merge_gone[FL];         /* records that left the merge before the cycle stepped to */
    int merge_n[FL];                  /* records in each FIFO */
    int merge_last;                   /* lane granted last */
    int merge_hold;                   /* lane granted in the cycle stepped to */
    int merge_leaving;                /* lane whose record leaves the merge in that cycle */
    int merge_most[FL];
    long long held_room;   /* cycles in which an OVERRUN record waited for room in the merge */
    long long held_credit; /* cycles in which an OVERRUN head waited for credit */
    int last_rec;

    /* frames */
    item_t *items;
    int item_head, item_n;
    uint64_t beat_data[80];
    int beat_n;
    int prev_value[CH], prev_erased[CH];
    uint64_t skip_cycle;

    /* counters */
    long long cnt[ZQMA_COUNTERS];
    long long discard_hi;
    long long timeout_slack; /* CNT_TIMEOUT may be this much higher, see tag_entry */

    /* tallies */
    long long fb_seen, frames_seen, gaps_seen, status_tally[8];
    long long accuracy_checked, accuracy_miss;
    long long bank_open_records;

    /* choices of the timer's interval made in the current call, and those it must repeat */
    int choice_n, choice[CHOICES], choice_ways[CHOICES];
    int forced_n, forced[CHOICES];
    int snapshot; /* the call started from a snapshot, so its choices can be kept open */
    int err_base; /* errors before the current call */
    int ret;      /* result of the current call */
    int swap_maybe; /* the swap may have completed: round condition open, old bank idle */

    int errors;
    int msg_n;
    char msg[MESSAGES][560];
    char last_error[512];
} model_t;

/* Every outcome that the timer's interval still leaves open is a world of
 * its own. Calls run in each, and a world is dropped as soon as it reports an
 * error that another world does not. */
static model_t *world[WORLDS];
static int worlds = 0;
static int worlds_most = 1;
static model_t *W;
#define m (*W)

static struct {
    int errors;
    int verbose;
    char last_error[512];
} g;

/* The sample streams are those that the ports carry, so they are shared by
 * every world. A window is drawn once whichever world opens it, and it never
 * overwrites samples that another window already holds. */
static struct {
    int gen_ready;
    double gain, noise;
    zqm_rng_t rng[FL];
    uint64_t seed;
    int ring[FL][RING];
    uint64_t win_lo[FL][8], win_hi[FL][8];
    int win_n[FL];
} sx;

static model_t *world_new(void)
{
    model_t *w = (model_t *)calloc(1, sizeof(model_t));
    if (!w)
        return NULL;
    w->rounds = (round_t *)calloc(ROUND_RING, sizeof(round_t));
    w->recs = (rec_t *)calloc(RECS, sizeof(rec_t));
    w->items = (item_t *)calloc(ITEMS, sizeof(item_t));
    if (!w->rounds || !w->recs || !w->items) {
        free(w->rounds);
        free(w->recs);
        free(w->items);
        free(w);
        return NULL;
    }
    return w;
}

static void world_free(model_t *w)
{
    free(w->rounds);
    free(w->recs);
    free(w->items);
    free(w);
}

static model_t *world_copy(const model_t *from)
{
    model_t *w = (model_t *)malloc(sizeof(model_t));
    if (!w)
        return NULL;
    *w = *from;
    w->rounds = (round_t *)malloc(ROUND_RING * sizeof(round_t));
    w->recs = (rec_t *)malloc(RECS * sizeof(rec_t));
    w->items = (item_t *)malloc(ITEMS * sizeof(item_t));
    if (!w->rounds || !w->recs || !w->items) {
        world_free(w);
        return NULL;
    }
    memcpy(w->rounds, from->rounds, ROUND_RING * sizeof(round_t));
    memcpy(w->recs, from->recs, RECS * sizeof(rec_t));
    memcpy(w->items, from->items, ITEMS * sizeof(item_t));
    return w;
}

static int ensure_alloc(void)
{
    if (!worlds) {
        world[0] = world_new();
        if (!world[0])
            return 0;
        worlds = 1;
    }
    if (!W)
        W = world[0];
    return 1;
}

#define ROUND(number) (&m.rounds[(uint16_t)(number) % ROUND_RING])

/* ERRORS */
static int error(const char *fmt, ...)
{
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(m.last_error, sizeof(m.last_error), fmt, ap);
    va_end(ap);
    m.errors++;
    if (m.msg_n < MESSAGES)
        snprintf(m.msg[m.msg_n++], sizeof(m.msg[0]), "zqma [%llu]: %s", (unsigned long long)m.now,
                 m.last_error);
    return 1;
}

static int world_open(uint64_t now);

static void wk_set_timer_delay(int delay)
{
    m.timer_delay = delay;
}

static int diff16(uint16_t a, uint16_t b)
{
    return (int)(int16_t)(uint16_t)(a - b);
}

static uint64_t umax(uint64_t a, uint64_t b)
{
    return a > b ? a : b;
}

static void wk_set_old_rules(int old_rules)
{
    m.old_rules = old_rules;
}

/* RESYNCHRONISATION PAIRS */
static void pending_clear(void)
{
    m.oor_armed = 0;
    for (int f = 0; f < FL; f++)
        m.group_pending[f] = 0;
}

/* FEEDLINES OUT OF STEP */
static const oos_set_t oos_none = {UINT64_MAX, UINT64_MAX};

static void oos_merge(oos_set_t *x, oos_set_t s)
{
    if (s.may < x->may)
        x->may = s.may;
    if (s.must < x->must)
        x->must = s.must;
}

static void stray_reset(int f)
{
    stray_t *k = &m.stray[f];
    memset(&k->base[0], 0, sizeof(oos_hyp_t));
    k->base[0].old = oos_none;
    k->base[0].fresh = oos_none;
    k->base_n = 1;
    k->ev_n = 0;
    k->clear_until = 0;
}

static void oos_push(stray_t *k, int kind, uint64_t key, uint64_t t, int value)
{
    if (k->ev_n == OOS_EVENTS) {
        error("OUT_OF_STEP: more than %d lead entries, reads and clears within %d cycles",
              OOS_EVENTS, OOS_KEEP);
        return;
    }
    int at = k->ev_n++;
    while (at > 0 && k->ev[at - 1].key > key) {
        k->ev[at] = k->ev[at - 1];
        at--;
    }
    oos_event_t *e = &k->ev[at];
    memset(e, 0, sizeof(*e));
    e->key = key;
    e->seq = k->seq++;
    e->kind = kind;
    e->t = t;
    e->value = value;
}

typedef struct {
    int slot[OOS_TABLE];
} oos_index_t;

static uint64_t oos_threshold; /* every later read is accepted in this cycle or after it */

static void oos_index_clear(oos_index_t *index)
{
    memset(index->slot, 0xff, sizeof(index->slot));
}

/* One form for states that no later read can tell apart: a set that every
 * later read must show or may show loses its cycles, and the sets a clear
 * erases are dropped once its bit has been cleared. */
static void oos_canon(oos_hyp_t *h)
{
    if (h->bit_done)
        h->old = oos_none;
    oos_set_t *slot[2] = {&h->old, &h->fresh};
    for (int s = 0; s < 2; s++) {
        if (slot[s]->must <= oos_threshold)
            slot[s]->may = slot[s]->must = 0;
        else if (slot[s]->may <= oos_threshold)
            slot[s]->may = 0;
    }
}

/* adds h to the set unless it is there already */
static void oos_add(oos_hyp_t *set, int *n, oos_index_t *index, const oos_hyp_t *from)
{
    oos_hyp_t h = *from;
    oos_canon(&h);
    const unsigned char *byte = (const unsigned char *)&h;
    uint32_t hash = 2166136261u;
    for (size_t i = 0; i < sizeof(h); i++)
        hash = (hash ^ byte[i]) * 16777619u;
    int at = (int)(hash % OOS_TABLE);
    while (index->slot[at] >= 0) {
        if (!memcmp(&set[index->slot[at]], &h, sizeof(h)))
            return;
        at = (at + 1) % OOS_TABLE;
    }
    if (*n == OOS_HYPS) {
        error("OUT_OF_STEP: more than %d states of one feedline open", OOS_HYPS);
        return;
    }
    index->slot[at] = *n;
    set[(*n)++] = h;
}

/* the count's clear, and the set of the same cycle that wins over it */
static int oos_count_clear(const oos_hyp_t *h, oos_hyp_t out[2])
{
    int n = 0;
    out[n] = *h;
    out[n].count = 0;
    out[n].count_done = 1;
    out[n].last_set = 0;
    out[n].last_grant = 0;
    if (out[n].bit_done)
        out[n].old = oos_none;
    n++;
    if (h->last_set && h->last_grant + OOS_CLEAR_WINDOW >= h->clear_a) {
        out[n] = *h;
        out[n].count_done = 1;
        out[n].last_set = 0;
        out[n].last_grant = 0;
        oos_merge(&out[n].fresh, (oos_set_t){h->last_grant + OOS_READ_EARLIEST,
                                             h->last_grant + OOS_READ_LATEST});
        if (out[n].bit_done)
            out[n].old = oos_none;
        n++;
    }
    return n;
}

static void oos_bit_clear(oos_hyp_t *h)
{
    h->bit_done = 1;
    if (h->count_done)
        h->old = oos_none;
}

/* both halves of a clear placed, its window closed */
static void oos_clear_end(oos_hyp_t *h)
{
    if (h->count_open || h->bit_open || !h->count_done || !h->bit_done)
        return;
    h->old = h->fresh;
    h->fresh = oos_none;
    h->clearing = h->count_done = h->bit_done = 0;
    h->clear_a = 0;
}

/* branches of every open half of a clear before the next event */
static void oos_branch(oos_hyp_t *set, int *n)
{
    static oos_hyp_t next[OOS_HYPS];
    static oos_index_t index;
    int next_n = 0;
    oos_index_clear(&index);
    for (int i = 0; i < *n; i++) {
        oos_add(next, &next_n, &index, &set[i]);
        if (set[i].count_open && !set[i].count_done) {
            oos_hyp_t out[2];
            int out_n = oos_count_clear(&set[i], out);
            for (int j = 0; j < out_n; j++) {
                oos_add(next, &next_n, &index, &out[j]);
                if (out[j].bit_open && !out[j].bit_done) {
                    oos_bit_clear(&out[j]);
                    oos_add(next, &next_n, &index, &out[j]);
                }
            }
        }
        if (set[i].bit_open && !set[i].bit_done) {
            oos_hyp_t h = set[i];
            oos_bit_clear(&h);
            oos_add(next, &next_n, &index, &h);
        }
    }
    memcpy(set, next, (size_t)next_n * sizeof(oos_hyp_t));
    *n = next_n;
}

/* a read accepted in r showing bit v; 0 when h cannot give it */
static int oos_read_one(const oos_hyp_t *h, uint64_t r, int v, oos_hyp_t out[2])
{
    oos_hyp_t base = *h;
    base.last_set = 0;
    base.last_grant = 0;
    oos_set_t *slot[2];
    int slots = 0;
    if (!base.bit_done)
        slot[slots++] = &base.old;
    if (base.clearing)
        slot[slots++] = &base.fresh;
    if (!v) {
        for (int s = 0; s < slots; s++) {
            if (r >= slot[s]->must)
                return 0;
            if (slot[s]->may != UINT64_MAX && slot[s]->may < r + 1)
                slot[s]->may = r + 1;
        }
        out[0] = base;
        return 1;
    }
    int n = 0;
    for (int s = 0; s < slots; s++) {
        if (r < slot[s]->may)
            continue;
        out[n] = base;
        oos_set_t *x = slot[s] == &base.old ? &out[n].old : &out[n].fresh;
        if (r < x->must)
            x->must = r;
        n++;
    }
    return n;
}

static void oos_event(oos_hyp_t *set, int *n, oos_event_t *e, int f)
{
    static oos_hyp_t next[OOS_HYPS];
    static oos_index_t index;
    int next_n = 0;
    oos_threshold = e->key / 8 + 1;
    if (e->kind != OOS_COUNT_OPEN)
        oos_branch(set, n);
    oos_index_clear(&index);
    for (int i = 0; i < *n; i++) {
        oos_hyp_t h = set[i];
        switch (e->kind) {
        case OOS_LEAD:
            h.last_set = 0;
            h.last_grant = 0;
            if (!e->value)
                h.count = 0;
            else if (h.count < OUT_OF_STEP_LEADS && ++h.count == OUT_OF_STEP_LEADS) {
                oos_set_t s = {e->t + OOS_READ_EARLIEST, e->t + OOS_READ_LATEST};
                oos_merge(h.clearing && h.count_done ? &h.fresh : &h.old, s);
                h.last_set = 1;
                h.last_grant = e->t;
            }
            oos_add(next, &next_n, &index, &h);
            break;
        case OOS_READ: {
            if (e->failed) {
                oos_add(next, &next_n, &index, &h);
                break;
            }
            oos_hyp_t out[2];
            int out_n = oos_read_one(&h, e->t, e->value, out);
            for (int j = 0; j < out_n; j++)
                oos_add(next, &next_n, &index, &out[j]);
            break;
        }
        case OOS_COUNT_OPEN:
            h.clearing = 1;
            h.count_open = 1;
            h.clear_a = e->t;
            oos_add(next, &next_n, &index, &h);
            break;
        case OOS_BIT_OPEN:
            h.bit_open = 1;
            oos_add(next, &next_n, &index, &h);
            break;
        case OOS_BIT_CLOSE:
            if (!h.bit_done)
                oos_bit_clear(&h);
            h.bit_open = 0;
            oos_clear_end(&h);
            oos_add(next, &next_n, &index, &h);
            break;
        case OOS_COUNT_CLOSE: {
            oos_hyp_t out[2];
            int out_n = 1;
            out[0] = h;
            if (!h.count_done)
                out_n = oos_count_clear(&h, out);
            for (int j = 0; j < out_n; j++) {
                out[j].count_open = 0;
                oos_clear_end(&out[j]);
                oos_add(next, &next_n, &index, &out[j]);
            }
            break;
        }
        case OOS_RESTART:
            h.count = 0;
            h.last_set = 0;
            h.last_grant = 0;
            oos_add(next, &next_n, &index, &h);
            break;
        }
    }
    if (e->kind == OOS_READ && !e->failed && next_n == 0) {
        e->failed = 1;
        error("bit %d %s in a read accepted in cycle %llu, which no order of the lead "
              "entries, sets and clears that the rules allow gives%s",
              f, e->value ? "set" : "clear", (unsigned long long)e->t,
              e->checked ? " (seen when a later clear was placed)" : "");
        return;
    }
    e->checked = 1;
    memcpy(set, next, (size_t)next_n * sizeof(oos_hyp_t));
    *n = next_n;
}

/* every state feedline f may be in after its events; older events go into the base */
static int oos_replay(int f, oos_hyp_t *set)
{
    stray_t *k = &m.stray[f];
    int n = k->base_n, folded = 0;
    uint64_t horizon = m.now > OOS_KEEP ? 8 * (m.now - OOS_KEEP) : 0;
    memcpy(set, k->base, (size_t)n * sizeof(oos_hyp_t));
    for (int i = 0; i < k->ev_n; i++) {
        oos_event(set, &n, &k->ev[i], f);
        if (k->ev[i].key < horizon && folded == i) {
            folded++;
            memcpy(k->base, set, (size_t)n * sizeof(oos_hyp_t));
            k->base_n = n;
        }
    }
    if (folded) {
        memmove(k->ev, k->ev + folded, (size_t)(k->ev_n - folded) * sizeof(oos_event_t));
        k->ev_n -= folded;
    }
    return n;
}

/* a lead entry of feedline f granted in cycle t, stray when LATE or OUT_OF_RANGE */
static void stray_lead(int f, uint64_t t, int stray)
{
    static oos_hyp_t set[OOS_HYPS];
    if (m.stray[f].ev_n >= OOS_EVENTS / 2)
        oos_replay(f, set);
    oos_push(&m.stray[f], OOS_LEAD, 8 * t + 4, t, stray);
}

/* A restart sets the counts to 0 and keeps the bits. */
static void stray_restart(void)
{
    for (int f = 0; f < FL; f++)
        oos_push(&m.stray[f], OOS_RESTART, 8 * m.now + 6, m.now, 0);
}

/* A W1C write accepted in cycle a and answered in b. The count's clear falls
 * among the lead entries granted from a - 8 to a + 8, and a set of the
 * entry just before it wins. The bit's clear is seen by reads accepted from
 * b on, and may be by those from a on. A read of cycle r sorts after the lead
 * entries granted up to r - 2. */
static void wk_out_of_step_clear(int mask, unsigned long long a, unsigned long long b)
{
    if (b <= a)
        b = a + 1;
    if (a < 1)
        a = 1;
    for (int f = 0; f < FL; f++) {
        if (!((mask >> f) & 1))
            continue;
        stray_t *k = &m.stray[f];
        uint64_t from = a > OOS_CLEAR_WINDOW ? 8 * (a - OOS_CLEAR_WINDOW) : 0;
        uint64_t until = 8 * (a + OOS_CLEAR_WINDOW) + 5;
        uint64_t bit_from = a > 1 ? 8 * (a - 1) - 7 : 0, bit_until = 8 * (b - 1) - 1;
        if (bit_until > until)
            until = bit_until;
        if (k->clear_until && from <= k->clear_until) {
            error("OUT_OF_STEP: W1C writes of bit %d accepted in cycle %llu and shortly before "
                  "are not modelled",
                  f, a);
            continue;
        }
        if (m.now > OOS_KEEP && from < 8 * (m.now - OOS_KEEP)) {
            error("OUT_OF_STEP: W1C write accepted in cycle %llu reported too late", a);
            continue;
        }
        k->clear_until = until + 1;
        oos_push(k, OOS_COUNT_OPEN, from, a, 0);
        oos_push(k, OOS_BIT_OPEN, bit_from, a, 0);
        oos_push(k, OOS_BIT_CLOSE, bit_until, a, 0);
        oos_push(k, OOS_COUNT_CLOSE, 8 * (a + OOS_CLEAR_WINDOW) + 5, a, 0);
    }
}

static int wk_out_of_step_read(unsigned long long r, unsigned int value)
{
    static oos_hyp_t set[OOS_HYPS];
    int before = m.errors;
    if (value >> FL)
        error("OUT_OF_STEP reads 0x%08x, reserved bits set", value);
    for (int f = 0; f < FL; f++) {
        oos_push(&m.stray[f], OOS_READ, r ? 8 * (r - 1) : 0, r, (value >> f) & 1);
        oos_replay(f, set);
    }
    return m.errors - before;
}

/* bits a read accepted in cycle r, after every event so far, may show (maybe)
 * and must show (sure) */
static void wk_out_of_step_bounds(unsigned long long r, int *maybe, int *sure)
{
    static oos_hyp_t set[OOS_HYPS];
    *maybe = *sure = 0;
    for (int f = 0; f < FL; f++) {
        int n = oos_replay(f, set), all = n > 0;
        for (int i = 0; i < n; i++) {
            oos_hyp_t out[2];
            if (oos_read_one(&set[i], r, 1, out))
                *maybe |= 1 << f;
            if (oos_read_one(&set[i], r, 0, out))
                all = 0;
        }
        if (all)
            *sure |= 1 << f;
    }
}

/* MAP */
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

static void map_counts(void)
{
    m.check_count = 0;
    m.data_count = 0;
    for (int c = 0; c < CH; c++)
        if (map_enabled(c)) {
            if (map_role(c))
                m.data_count++;
            else
                m.check_count++;
        }
}

static int position_of(int ch)
{
    return map_role(ch) ? m.check_count + map_index(ch) : map_index(ch);
}

static int expected_size(int final_bit)
{
    return final_bit ? m.check_count + m.data_count : m.check_count;
}

static void highest_note(uint64_t c);
static void swap_check_due(uint64_t t);
static int round_condition(uint64_t c);
static int round_condition_open(uint64_t c);
static int wk_swap_resolve(unsigned int r_swap, unsigned long long response_cycle);
static int bank_rule(uint64_t c, uint16_t round);

/* RESET */
static void wk_reset(void)
{
    ensure_alloc();
    memset(m.map, 0, sizeof(m.map));
    for (int f = 0; f < FL; f++) {
        m.decim[f] = 4;
        m.boxcars[f] = 60;
        m.align[f] = 0;
        m.kernel_len[0][f] = 1;
        m.kernel_len[1][f] = 1;
        m.end[f] = 0;
        sx.win_n[f] = 0;
        m.q_len[f][0] = m.q_len[f][1] = 0;
        m.q_head[f][0] = m.q_head[f][1] = 0;
        m.pend_n[f] = 0;
        m.ovr_n[f] = 0;
        m.ovr_head[f] = 0;
        for (int k = 0; k < BUSY_RING; k++)
            m.busy_tag[f][k] = UINT64_MAX;
        for (int k = 0; k < LANE_RING; k++)
            m.lane_tag[f][k] = UINT64_MAX;
        m.lane_in[f] = 0;
        m.merge_gone[f] = 0;
        m.merge_n[f] = 0;
        m.merge_most[f] = 0;
        stray_reset(f);
    }
    memset(m.freq, 0, sizeof(m.freq));
    memset(m.phase, 0, sizeof(m.phase));
    memset(m.out_shift, 0, sizeof(m.out_shift));
    memset(m.param_known, 0, sizeof(m.param_known));
    memset(m.staging, 0, sizeof(m.staging));
    m.timeout = 0x10000;
    m.depth = 16;
    m.round_start = 0;
    m.enabled = 0;
    m.check_count = m.data_count = 0;
    m.active = 0;
    m.pending = 0;
    m.swap_window = 0;
    m.swap_due = 0;
    m.swap_lag = 0;
    m.swap_done_known = 0;
    m.swap_effect_known = 0;
    m.swap_exact = 0;
    m.swap_own = 0;
    m.swap_from = 0;
    m.resync_n = 0;
    for (int b = 0; b < 2; b++) {
        m.bank_until[b] = 0;
        m.bank_ovr[b] = 0;
        m.bank_acc_valid[b] = 0;
    }
    m.highest_valid = 0;
    m.hh_n = 0;
    m.pointer[0] = m.pointer[1] = 3;
    m.merge_last = 3;
    m.merge_hold = -1;
    m.merge_leaving = -1;
    m.held_room = 0;
    m.held_credit = 0;
    for (int k = 0; k < TRIGS; k++)
        m.trig[k].used = 0;
    m.now = 0;
    m.stepped = 0;
    m.shots = 0;
    m.gen = 0;
    m.h = 0;
    m.h_base = 0;
    m.next_open = 0;
    m.hist_n = 0;
    m.p_sched = 0;
    m.p_sched_hi = 0;
    m.p_hist = -1;
    m.p_soft = 0;
    m.swap_maybe = 0;
    pending_clear();
    memset(m.rounds, 0, ROUND_RING * sizeof(round_t));
    m.item_head = m.item_n = 0;
    m.beat_n = 0;
    for (int c = 0; c < CH; c++) {
        m.prev_value[c] = 0;
        m.prev_erased[c] = 1;
    }
    memset(m.cnt, 0, sizeof(m.cnt));
    m.discard_hi = 0;
    m.timeout_slack = 0;
    m.last_rec = -1;
}

static void wk_gen_noise(unsigned long long seed, double gain, double noise)
{
    sx.seed = seed;
    sx.gain = gain;
    sx.noise = noise;
    for (int f = 0; f < FL; f++) {
        sx.rng[f].s = (seed + 1) * 0x9E3779B97F4A7C15ULL + (uint64_t)f * 0x632BE59BD9B4E019ULL;
        if (!sx.rng[f].s)
            sx.rng[f].s = 1;
    }
    sx.gen_ready = 1;
}

/* FIRMWARE */
static int wk_map_collides(int channel, unsigned int word)
{
    if (channel < 0 || channel >= CH)
        return 1;
    if (word >> 31) {
        for (int c = 0; c < CH; c++)
            if (c != channel && map_enabled(c) && map_role(c) == (int)((word >> 16) & 1) &&
                map_index(c) == (int)((word >> 8) & 0xff))
                return 1;
    }
    return 0;
}

static int wk_write_map(int channel, unsigned int word)
{
    word &= 0x8001ffffu;
    if (wk_map_collides(channel, word))
        return 1;
    m.map[channel] = word;
    map_counts();
    return 0;
}

static int wk_enable_allowed(void)
{
    /* indices are unique per role, so below the count means exactly 0 to count - 1 */
    if (m.check_count < 1)
        return 0;
    for (int c = 0; c < CH; c++) {
        if (!map_enabled(c))
            continue;
        int idx = map_index(c);
        if (idx >= (map_role(c) ? m.data_count : m.check_count))
            return 0;
    }
    return 1;
}

static int widest_window(void)
{
    int w = 0;
    for (int f = 0; f < FL; f++)
        if (m.decim[f] * m.boxcars[f] > w)
            w = m.decim[f] * m.boxcars[f];
    return w;
}

static int wk_write_feedline(int f, unsigned int word)
{
    int d = word & 0x7f, b = (word >> 8) & 0x7ff, a = (word >> 24) & 0x1f;
    if (f < 0 || f >= FL || d < 4 || d > 64 || b < 1 || d * b < 240 || d * b > 4800 ||
        (uint32_t)((d * b + 3) / 4 + 64) > m.timeout)
        return 1;
    m.decim[f] = d;
    m.boxcars[f] = b;
    m.align[f] = a;
    return 0;
}

static int wk_write_timeout(unsigned int value)
{
    value &= 0xffffff;
    if (value == 0 || value < (unsigned int)((widest_window() + 3) / 4 + 64))
        return 1;
    m.timeout = value;
    return 0;
}

static int wk_write_depth(unsigned int value)
{
    value &= 0x1f;
    if (value < 1 || value > 16)
        return 1;
    m.depth = value;
    return 0;
}

static void wk_write_round_start(unsigned int value)
{
    m.round_start = (uint16_t)value;
}

static void wk_write_freq(int channel, unsigned int value)
{
    if (channel >= 0 && channel < CH)
        m.freq[channel] = value;
}

static void wk_write_phase(int channel, unsigned int value)
{
    if (channel >= 0 && channel < CH)
        m.phase[channel] = value;
}

static int shadow(void)
{
    return !m.active;
}

static int wk_write_kernel_len(int f, unsigned int value)
{
    value &= 0x1ff;
    if (f < 0 || f >= FL || value < 1 || value > 256)
        return 1;
    m.kernel_len[shadow()][f] = (int)value;
    return 0;
}

static int wk_write_out_shift(int channel, unsigned int value)
{
    value &= 0x3f;
    if (channel < 0 || channel >= CH || value > 47)
        return 1;
    m.out_shift[shadow()][channel] = (int)value;
    return 0;
}

static void wk_write_tap(int f, int tap, int tone, unsigned int wdata)
{
    if (f < 0 || f >= FL || tap < 0 || tap >= TAPS || tone < 0 || tone >= TONES)
        return;
    m.taps_i[shadow()][f][tone][tap] = (int)(int16_t)(wdata & 0xffff);
    m.taps_q[shadow()][f][tone][tap] = (int)(int16_t)(wdata >> 16);
}

static void wk_write_param(int channel, int state, int word, unsigned int value)
{
    if (channel < 0 || channel >= CH || state < 0 || state > 2 || word < 0 || word > 3)
        return;
    if (word < 3) {
        m.staging[word] = value;
        return;
    }
    int b = shadow();
    for (int w = 0; w < 3; w++)
        m.params[b][channel][4 * state + w] = m.staging[w];
    m.params[b][channel][4 * state + 3] = value;
    m.param_known[b][channel] |= 1u << state;
}

static int wk_param_words(int bank, int channel, unsigned int words[12])
{
    if (bank < 0 || bank > 1 || channel < 0 || channel >= CH)
        return -1;
    memcpy(words, m.params[bank][channel], sizeof(m.params[bank][channel]));
    return m.param_known[bank][channel] == 7 ? 0 : -1;
}

static unsigned int wk_read_reg(int addr, int *known)
{
    *known = 1;
    if (addr >= 0x0200 && addr < 0x0210) {
        int f = (addr - 0x0200) / 4;
        return (unsigned int)m.decim[f] | ((unsigned int)m.boxcars[f] << 8) |
               ((unsigned int)m.align[f] << 24);
    }
    if (addr >= 0x0210 && addr < 0x0220)
        return (unsigned int)m.kernel_len[shadow()][(addr - 0x0210) / 4];
    if (addr >= 0x0280 && addr < 0x0300)
        return (unsigned int)m.out_shift[shadow()][(addr - 0x0280) / 4];
    if (addr >= 0x0300 && addr < 0x0380)
        return m.freq[(addr - 0x0300) / 4];
    if (addr >= 0x0380 && addr < 0x0400)
        return m.phase[(addr - 0x0380) / 4];
    if (addr >= 0x0400 && addr < 0x0480)
        return m.map[(addr - 0x0400) / 4];
    switch (addr) {
    case 0x0000:
        return 0x5A515244u;
    case 0x0004:
        return 0x00200401u;
    case 0x0018:
        return m.round_start;
    case 0x001C:
        return m.timeout;
    case 0x0020:
        return m.depth;
    case 0x0024:
        return (unsigned int)m.check_count | ((unsigned int)m.data_count << 16);
    case 0x002C:
        return ZQMA_FB_LATENCY;
    case 0x0030:
        return ZQM_VERSION;
    default:
        break;
    }
    *known = 0;
    return 0;
}

static void erase_prev(void)
{
    for (int c = 0; c < CH; c++) {
        m.prev_value[c] = 0;
        m.prev_erased[c] = 1;
    }
}

static void wk_restart(void)
{
    stray_restart();
    m.h = m.round_start;
    m.h_base = m.round_start;
    m.next_open = m.round_start;
    m.hist_n = 0;
    m.shots = 0;
    m.gen = (m.gen + 1) & 0xfff;
    m.highest_valid = 0;
    highest_note(m.now);
    pending_clear();
    m.pointer[0] = m.pointer[1] = 3;
    m.swap_window = 0;
    m.swap_due = 0;
    m.swap_maybe = 0;
    m.swap_done_known = 0;
    m.p_hist = -1;
    if (m.pending) {
        m.pending = 0;
        m.active = !m.active;
        m.cnt[ZQM_CNT_SWAPS]++;
    }
    erase_prev();
    /* frames left over from before the restart are none: it is only accepted when drained */
    m.item_head = m.item_n = 0;
}

static void wk_enable(int on)
{
    m.enabled = on;
}

static void wk_clear_counters(void)
{
    memset(m.cnt, 0, sizeof(m.cnt));
    m.discard_hi = 0;
    m.timeout_slack = 0;
}

/* H HISTORY */
static uint64_t umin(uint64_t a, uint64_t b)
{
    return a < b ? a : b;
}

/* A change of the window base comes in one cycle from lo to hi. Only a
 * handover after a round its timer closed has lo < hi. */
static void h_set(uint64_t lo, uint64_t hi, uint16_t value, int soft)
{
    if (m.hist_n == HIST) {
        m.h_base = m.hist_value[0];
        memmove(&m.hist_cycle[0], &m.hist_cycle[1], (HIST - 1) * sizeof(uint64_t));
        memmove(&m.hist_hi[0], &m.hist_hi[1], (HIST - 1) * sizeof(uint64_t));
        memmove(&m.hist_value[0], &m.hist_value[1], (HIST - 1) * sizeof(uint16_t));
        memmove(&m.hist_soft[0], &m.hist_soft[1], (HIST - 1) * sizeof(uint8_t));
        m.hist_n--;
        if (m.p_hist >= 0)
            m.p_hist--;
    }
    m.hist_cycle[m.hist_n] = lo;
    m.hist_hi[m.hist_n] = hi < lo ? lo : hi;
    m.hist_value[m.hist_n] = value;
    m.hist_soft[m.hist_n] = (uint8_t)soft;
    m.hist_n++;
    m.h = value;
}

/* The window base of cycle t came from a handover that the design may make up
 * to 24 cycles later than the model, after a round its timer closed */
static int h_soft_at(uint64_t t)
{
    for (int k = m.hist_n - 1; k >= 0; k--)
        if (m.hist_cycle[k] <= t)
            return (m.hist_soft[k] || m.hist_hi[k] > m.hist_cycle[k]) && t < m.hist_cycle[k] + 25;
    return 0;
}

/* window base as it is in cycle t, every change taken at its earliest cycle;
 * before every recorded change it is the oldest value kept */
static uint16_t h_at(uint64_t t)
{
    for (int k = m.hist_n - 1; k >= 0; k--)
        if (m.hist_cycle[k] <= t)
            return m.hist_value[k];
    return m.hist_n ? m.h_base : m.h;
}

/* HANDOVER CYCLES */
/* Handover cycles of the held rounds in order, as far as their closing and the
 * choices made allow. A round still open may have been closed by its timer
 * from the first cycle of its interval on, with no latest cycle yet. */
static void schedule(void)
{
    int held = diff16(m.next_open, m.h);
    uint64_t lo_prev = m.p_sched, hi_prev = m.p_sched_hi;
    int soft = m.p_soft;
    for (int k = 0; k < held; k++) {
        round_t *rd = ROUND(m.h + k);
        uint64_t lo, hi;
        if (rd->state == R_CLOSED) {
            lo = umax(umax(rd->close_lo + HAND_DELAY, lo_prev + 1), rd->pin_lo);
            hi = hi_prev == NEVER ? NEVER : umax(rd->close_hi + HAND_DELAY, hi_prev + 1);
            rd->soft = rd->by_timer || (soft && hi_prev + 1 > rd->close_hi + HAND_DELAY);
        } else if (rd->state == R_OPEN) {
            lo = umax(umax(rd->expiry_lo - 1 + HAND_DELAY, lo_prev + 1), rd->pin_lo);
            hi = NEVER;
            rd->soft = 1;
        } else {
            break;
        }
        hi = umin(hi, rd->pin_hi);
        if (hi < lo)
            hi = lo;
        rd->hand_lo = lo;
        rd->hand_hi = hi;
        lo_prev = lo;
        hi_prev = hi;
        soft = rd->soft;
    }
}

/* CHOICES OF THE TIMER'S INTERVAL */
/* A choice among ways outcomes, the first taken unless a replay forces another.
 * The call then runs again from its snapshot for every other way. */
static int choose(int ways)
{
    if (ways < 2)
        return 0;
    if (m.choice_n == CHOICES) {
        error("model: more than %d choices of the timer's interval in one cycle", CHOICES);
        return 0;
    }
    int k = m.choice_n++;
    int pick = k < m.forced_n ? m.forced[k] : 0;
    if (!m.snapshot && k >= m.forced_n)
        error("model: a choice of the timer's interval arose where the model keeps no snapshot");
    m.choice[k] = pick;
    m.choice_ways[k] = ways;
    return pick;
}

/* A change of the window base that may or may not have come by some cycle:
 * a recorded change (hist >= 0) or the handover of a held round. */
typedef struct {
    int hist;
    uint16_t round;
    uint16_t value;
} change_t;

/* The changes that may have come by cycle x and may not, in order, and the
 * window base before them. */
static int h_open_changes(uint64_t x, uint16_t *base, change_t *c, int max)
{
    int n = 0, all = 1;
    *base = m.hist_n ? m.h_base : m.h;
    for (int k = 0; k < m.hist_n; k++) {
        if (m.hist_hi[k] <= x) {
            *base = m.hist_value[k];
            n = 0;
        } else if (m.hist_cycle[k] <= x) {
            if (n < max)
                c[n++] = (change_t){k, 0, m.hist_value[k]};
        } else {
            all = 0;
            break;
        }
    }
    if (!all)
        return n;
    schedule();
    int held = diff16(m.next_open, m.h);
    for (int k = 0; k < held; k++) {
        round_t *rd = ROUND(m.h + k);
        if (rd->state != R_CLOSED && rd->state != R_OPEN)
            break;
        if (rd->hand_lo > x)
            break;
        if (rd->hand_hi <= x) {
            *base = (uint16_t)(m.h + k + 1);
            n = 0;
        } else if (n < max) {
            c[n++] = (change_t){-1, (uint16_t)(m.h + k), (uint16_t)(m.h + k + 1)};
        }
    }
    return n;
}

/* the change came in cycle x or before */
static void pin_by(const change_t *c, uint64_t x)
{
    if (c->hist >= 0) {
        int k = c->hist;
        m.hist_hi[k] = umin(m.hist_hi[k], x);
        for (int j = k; j > 0; j--)
            if (m.hist_hi[j - 1] >= m.hist_hi[j])
                m.hist_hi[j - 1] = umax(m.hist_cycle[j - 1], m.hist_hi[j] - 1);
        if (m.p_hist >= 0)
            m.p_sched_hi = m.hist_hi[m.p_hist];
        return;
    }
    round_t *rd = ROUND(c->round);
    rd->pin_hi = umin(rd->pin_hi, x);
    if (rd->state == R_OPEN) {
        /* handed over by x, so its timer expired by x - 4 */
        rd->expiry_hi = umin(rd->expiry_hi, x + 1 - HAND_DELAY);
        if (rd->expiry_hi < rd->expiry_lo)
            rd->expiry_hi = rd->expiry_lo;
        rd->state = R_CLOSED;
        rd->close_lo = rd->expiry_lo - 1;
        rd->close_hi = rd->expiry_hi - 1;
        rd->by_timer = 1;
    }
}

/* the change came after cycle x */
static void pin_after(const change_t *c, uint64_t x)
{
    if (c->hist >= 0) {
        int k = c->hist;
        m.hist_cycle[k] = umax(m.hist_cycle[k], x + 1);
        for (int j = k + 1; j < m.hist_n; j++)
            if (m.hist_cycle[j] <= m.hist_cycle[j - 1])
                m.hist_cycle[j] = m.hist_cycle[j - 1] + 1;
        for (int j = k; j < m.hist_n; j++)
            if (m.hist_hi[j] < m.hist_cycle[j])
                m.hist_hi[j] = m.hist_cycle[j];
        if (m.p_hist >= 0) {
            m.p_sched = m.hist_cycle[m.p_hist];
            m.p_sched_hi = m.hist_hi[m.p_hist];
        }
        return;
    }
    round_t *rd = ROUND(c->round);
    rd->pin_lo = umax(rd->pin_lo, x + 1);
}

/* Window base in cycle x for a caller that only tells the values apart by
 * outcome(value, arg). Where the open changes give more than one outcome, the
 * outcomes are choices, and the changes are pinned to the one taken. The
 * first way is that of the earliest changes. The value returned is the
 * earliest of its outcome, which has the fewest changes behind it. */
static uint16_t h_choose(uint64_t x, int (*outcome)(uint16_t, const void *), const void *arg)
{
    change_t c[40];
    uint16_t base;
    int n = h_open_changes(x, &base, c, 40);
    uint16_t value[41];
    int kind[41];
    value[0] = base;
    for (int j = 1; j <= n; j++)
        value[j] = c[j - 1].value;
    for (int j = 0; j <= n; j++)
        kind[j] = outcome(value[j], arg);
    /* runs of one outcome, the latest value first */
    int first[41], last[41], runs = 0;
    for (int j = n; j >= 0; j--) {
        if (runs && kind[j] == kind[first[runs - 1]]) {
            first[runs - 1] = j;
            continue;
        }
        first[runs] = last[runs] = j;
        runs++;
    }
    if (runs == 1)
        return value[0];
    int r = choose(runs);
    if (first[r] > 0)
        for (int j = 0; j < first[r]; j++)
            pin_by(&c[j], x - (uint64_t)(first[r] - 1 - j));
    if (last[r] < n)
        pin_after(&c[last[r]], x);
    return value[first[r]];
}

/* 1 when the window base has certainly reached target in cycle x, 0 when it
 * certainly has not, 2 when that is still open */
static int h_reached(uint64_t x, uint16_t target)
{
    change_t c[40];
    uint16_t base;
    int n = h_open_changes(x, &base, c, 40);
    int lo = diff16(base, target) >= 0;
    int hi = diff16(n ? c[n - 1].value : base, target) >= 0;
    return lo == hi ? lo : 2;
}

/* SWAP */
static void highest_note(uint64_t c)
{
    if (m.hh_n == HIST) {
        memmove(&m.hh_cycle[0], &m.hh_cycle[1], (HIST - 1) * sizeof(uint64_t));
        memmove(&m.hh_value[0], &m.hh_value[1], (HIST - 1) * sizeof(int));
        m.hh_n--;
    }
    m.hh_cycle[m.hh_n] = c;
    m.hh_value[m.hh_n] = m.highest_valid ? m.highest : -1;
    m.hh_n++;
}

/* highest round as it is after the triggers of cycle t, -1 when clear */
static int highest_at(uint64_t t)
{
    for (int k = m.hh_n - 1; k >= 0; k--)
        if (m.hh_cycle[k] <= t)
            return m.hh_value[k];
    return -1;
}

static uint16_t r_swap_at(uint64_t t)
{
    int hi = highest_at(t);
    return hi < 0 ? h_at(t) : (uint16_t)(hi + 1);
}

static void wk_swap_write(unsigned long long cycle)
{
    m.swap_early = 0;
    m.swap_own = 0;
    if (m.pending || m.swap_window)
        return;
    m.swap_own = 1;
    m.swap_window = 1;
    m.swap_a = cycle;
    m.swap_effect = cycle + SWAP_EFFECT;
    m.swap_effect_known = 1;
    m.swap_exact = 0;
    m.swap_done_known = 0;
}

/* Highest round as it is in cycle e. A resynchronisation granted in cycle g
 * sets it only from g + 4, though the model notes it at g, so one granted in
 * e - 3 to e - 1 is left out: the value before the earliest such grant, raised
 * by the triggers accepted since. */
static int highest_in(uint64_t e)
{
    uint64_t first = e;
    for (int k = 0; k < m.resync_n; k++)
        if (m.resync_e[k] < e && m.resync_e[k] + 4 > e && m.resync_e[k] < first)
            first = m.resync_e[k];
    if (first == e)
        return highest_at(e - 1);
    int hi = highest_at(first - 1);
    for (int k = 1; k <= TRIGS; k++) {
        trig_t *t = &m.trig[(m.trig_next - k + TRIGS) % TRIGS];
        if (!t->used || t->acc < first)
            break;
        if (t->raises && t->acc < e && (hi < 0 || diff16((uint16_t)t->round, (uint16_t)hi) > 0))
            hi = t->round;
    }
    return hi;
}

/* The request takes effect in cycle e (SWAP_EFFECT after the write's
 * acceptance: a swap that completes at once shows in ACTIVE_BANK from A + 6).
 * R_swap counts the triggers accepted before e, and every trigger from e on
 * follows the rule. */
static void swap_take_effect(uint64_t e)
{
    int hi = highest_in(e);
    uint16_t r = hi < 0 ? h_at(e) : (uint16_t)(hi + 1);
    m.swap_window = 0;
    m.pending = 1;
    m.r_swap = r;
    m.swap_due = 0;
    m.swap_soft = 0;
    m.swap_x_known = 0;
    m.swap_early = 1;
    m.swap_early_r = r;
    m.swap_exact = 1;
    /* in the effect cycle itself only with no round opened since the restart */
    m.swap_from = hi < 0 ? e : e + 1;
    swap_check_due(e);
}

static void set_trig_mask(trig_t *t, int mask)
{
    t->bank_mask = mask;
    t->bank = mask == 3 ? -1 : (mask == 2);
}

/* Under the former rules R_swap is known at the write response when the
 * highest round did not move between the write's acceptance and its response.
 * The swap then takes effect for the model at once, so that the triggers
 * accepted before the R_SWAP read are judged swap-late by the rule; the read is
 * checked against it. Otherwise the request took effect in A + 5 and the
 * response must come after that. */
static int wk_swap_response(unsigned long long response_cycle)
{
    if (!m.old_rules && m.swap_effect_known && response_cycle <= m.swap_effect)
        return error("SWAP write accepted in cycle %llu answered in cycle %llu, not after its "
                     "effect in cycle %llu",
                     (unsigned long long)m.swap_a, response_cycle,
                     (unsigned long long)m.swap_effect);
    if (!m.swap_window)
        return 0;
    uint16_t lo = r_swap_at(m.swap_a), hi = r_swap_at(response_cycle);
    if (lo != hi)
        return 0;
    int errors = wk_swap_resolve(lo, response_cycle);
    m.swap_early = 1;
    m.swap_early_r = lo;
    return errors;
}

static int wk_swap_resolve(unsigned int r_swap, unsigned long long response_cycle)
{
    int before = m.errors;
    if (!m.swap_window) {
        if (m.swap_early && (uint16_t)r_swap != m.swap_early_r)
            error("R_SWAP %u, the highest round gave %u at the write response", r_swap,
                  m.swap_early_r);
        m.swap_early = 0;
        return m.errors - before;
    }
    uint16_t lo = r_swap_at(m.swap_a), hi = r_swap_at(response_cycle);
    uint16_t r = (uint16_t)r_swap;
    if (diff16(r, lo) < 0 || diff16(hi, r) < 0)
        error("R_SWAP %u for a request accepted in cycle %llu and answered in %llu: %u to %u "
              "allowed",
              r, (unsigned long long)m.swap_a, response_cycle, lo, hi);
    m.swap_window = 0;
    m.pending = 1;
    m.r_swap = r;
    m.swap_due = 0;
    m.swap_soft = 0;
    m.swap_x_known = 0;
    m.swap_from = 0;
    for (uint64_t t = response_cycle + 1; t <= m.now && !m.swap_x_known; t++)
        if (diff16(h_at(t), r) >= 0) {
            m.swap_x_known = 1;
            m.swap_x = t;
        }
    swap_check_due(m.now);
    int old = m.active;
    for (int k = 1; k <= TRIGS; k++) {
        trig_t *t = &m.trig[(m.trig_next - k + TRIGS) % TRIGS];
        if (!t->used || t->acc <= m.swap_a)
            break;
        /* Triggers after the response follow the rule. Those before it may have come
         * before the request took effect, when the active bank held. */
        int mask = bank_rule(t->acc, (uint16_t)t->round);
        if (t->acc <= response_cycle)
            mask |= 1 << old;
        if (t->bank >= 0) {
            if (!((mask >> t->bank) & 1))
                error("trigger of round %d accepted in cycle %llu on feedline %d took bank %d, "
                      "which R_swap %u rules out",
                      t->round, (unsigned long long)t->acc, t->f, t->bank, r);
            continue;
        }
        set_trig_mask(t, mask);
    }
    return m.errors - before;
}

static void wk_swap_refused(void)
{
    /* the write's own request took effect, so a refusal is wrong; a write that met an older
     * pending swap is refused by the rule */
    if (m.swap_own && m.swap_exact && m.pending && !m.swap_window) {
        m.swap_own = 0;
        error("SWAP write accepted in cycle %llu refused, with no swap pending when it took "
              "effect in cycle %llu",
              (unsigned long long)m.swap_a, (unsigned long long)m.swap_effect);
        return;
    }
    m.swap_own = 0;
    if (!m.swap_window)
        return;
    m.swap_window = 0;
    for (int k = 1; k <= TRIGS; k++) {
        trig_t *t = &m.trig[(m.trig_next - k + TRIGS) % TRIGS];
        if (!t->used || t->acc <= m.swap_a)
            break;
        set_trig_mask(t, 1 << m.active);
    }
}

static int wk_swap_pending(void)
{
    return m.pending || m.swap_window;
}

static int wk_swap_x(unsigned long long *x)
{
    *x = m.swap_x;
    return m.pending && m.swap_x_known;
}

static int wk_active_bank(void)
{
    return m.active;
}

static void swap_complete(void)
{
    m.pending = 0;
    m.swap_due = 0;
    m.swap_maybe = 0;
    m.active = !m.active;
    m.cnt[ZQM_CNT_SWAPS]++;
}

static int wk_swap_seen(unsigned long long cycle, int pending)
{
    int before = m.errors;
    uint64_t soft = m.swap_soft ? 25 : 0;
    if (pending && !m.pending && !m.swap_window && m.swap_done_known &&
        m.swap_done_at + 1 + READ_SLACK + soft < cycle)
        error("swap still pending in cycle %llu; the rule completes it in cycle %llu", cycle,
              (unsigned long long)m.swap_done_at);
    if (pending && m.pending && m.swap_due &&
        cycle > m.swap_due_at + SWAP_SLACK + READ_SLACK + soft)
        error("swap still pending in cycle %llu; the rule allows its completion from cycle %llu",
              cycle, (unsigned long long)m.swap_due_at);
    else if (pending && m.pending && !m.old_rules && m.swap_x_known &&
             cycle > m.swap_x + ZQMA_SWAP_BOUND + READ_SLACK + soft)
        error("swap still pending in cycle %llu, more than %d cycles after the round condition "
              "held in cycle %llu",
              cycle, ZQMA_SWAP_BOUND, (unsigned long long)m.swap_x);
    if (!pending && m.pending) {
        if (!m.swap_due && !m.swap_maybe)
            error("swap done by cycle %llu: the window base is %u, R_swap %u, and the old bank "
                  "%d is busy until %llu",
                  cycle, h_at(cycle), m.r_swap, m.active,
                  (unsigned long long)m.bank_until[m.active]);
        else if ((long long)(cycle - m.swap_due_at) > m.swap_lag)
            m.swap_lag = (long long)(cycle - m.swap_due_at);
        swap_complete();
    }
    return m.errors - before;
}

/* The swap may complete in cycle t once the window base has reached R_swap and
 * nothing of the old bank is in flight: no trigger of the cycle chose it, no
 * record of it has yet to enter its lane, no window of it runs. */
static void swap_check_due(uint64_t t)
{
    int old = m.active;
    int idle = m.bank_until[old] < t && m.bank_ovr[old] == 0 &&
               !(m.bank_acc_valid[old] && m.bank_acc[old] >= t);
    int condition = m.pending && !m.swap_due && t >= m.swap_from ? round_condition_open(t) : 0;
    /* A swap whose round condition is still open is completed by the first
     * trigger that depends on it, or by a STATUS read. */
    m.swap_maybe = condition == 2 && idle;
    if (condition == 1 && idle) {
        m.swap_due = 1;
        m.swap_due_at = t;
        m.swap_soft = h_soft_at(t);
    }
}

static void swap_advance(uint64_t c)
{
    if (!m.pending || !c)
        return;
    if (!m.swap_x_known && h_reached(c, m.r_swap) == 1) {
        m.swap_x_known = 1;
        m.swap_x = c;
    }
    swap_check_due(c - 1);
    /* The specification fixes the completion cycle, and the swap-late triggers
     * depend on it, so the model completes exactly when the rule allows. */
    if (m.swap_due && !m.old_rules) {
        m.swap_done_at = m.swap_due_at;
        m.swap_done_known = 1;
        swap_complete();
    }
    if (m.swap_due && c > m.swap_due_at + SWAP_SLACK)
        swap_complete();
}

/* SAMPLES */
static void noise_sample(int f, uint64_t n, int *x)
{
    (void)n;
    double v = sx.noise * zqm_rng_normal(&sx.rng[f]);
    double r = floor(v + 0.5);
    *x = (int)(r < -8192.0 ? -8192.0 : (r > 8191.0 ? 8191.0 : r));
}

/* a sample that a window already drawn holds */
static int sample_drawn(int f, uint64_t n)
{
    for (int k = 0; k < sx.win_n[f]; k++)
        if (n >= sx.win_lo[f][k] && n < sx.win_hi[f][k])
            return 1;
    return 0;
}

static void draw_window(int f, trig_t *t)
{
    int w = m.decim[f] * m.boxcars[f];
    static int tr_i[TONES][ZQM_TRACE_LEN], tr_q[TONES][ZQM_TRACE_LEN];
    int states[TONES];
    /* another world opened this window already */
    for (int k = 0; k < sx.win_n[f]; k++)
        if (sx.win_lo[f][k] == t->start && sx.win_hi[f][k] == t->start + (uint64_t)w)
            return;
    for (int k = 0; k < TONES; k++) {
        states[k] = -1;
        if (!((t->mask >> k) & 1) || !sx.gen_ready)
            continue;
        int ii, qq, st;
        int want = t->prepared < 3 ? t->prepared : -1;
        if (zqm_gen_trace_state(8 * f + k, want, tr_i[k], tr_q[k], &ii, &qq, &st) == 0)
            states[k] = st;
    }
    for (int n = 0; n < w; n++) {
        if (sample_drawn(f, t->start + (uint64_t)n))
            continue;
        double v = sx.noise * zqm_rng_normal(&sx.rng[f]);
        int idx = (int)(((uint64_t)n * ZQM_TRACE_LEN) / (uint64_t)w);
        for (int k = 0; k < TONES; k++) {
            if (states[k] < 0)
                continue;
            uint32_t p = m.phase[8 * f + k] + (uint32_t)n * m.freq[8 * f + k];
            double theta = 2.0 * 3.14159265358979323846 * (double)p / 4294967296.0;
            v += sx.gain * (tr_i[k][idx] * cos(theta) - tr_q[k][idx] * sin(theta));
        }
        double r = floor(v + 0.5);
        sx.ring[f][(t->start + (uint64_t)n) % RING] =
            (int)(r < -8192.0 ? -8192.0 : (r > 8191.0 ? 8191.0 : r));
    }
    if (sx.win_n[f] == 8) {
        memmove(&sx.win_lo[f][0], &sx.win_lo[f][1], 7 * sizeof(uint64_t));
        memmove(&sx.win_hi[f][0], &sx.win_hi[f][1], 7 * sizeof(uint64_t));
        sx.win_n[f]--;
    }
    sx.win_lo[f][sx.win_n[f]] = t->start;
    sx.win_hi[f][sx.win_n[f]] = t->start + (uint64_t)w;
    sx.win_n[f]++;
}

static void window_result(int f, trig_t *t, int bank)
{
    static int x[ZQM_FE_W_MAX];
    int w = m.decim[f] * m.boxcars[f];
    for (int n = 0; n < w; n++)
        x[n] = sx.ring[f][(t->start + (uint64_t)n) % RING];
    for (int k = 0; k < TONES; k++) {
        int len = m.kernel_len[bank][f];
        zqm_fe_window_tone(x, m.decim[f], m.boxcars[f], m.freq[8 * f + k], m.phase[8 * f + k],
                           m.taps_i[bank][f][k], m.taps_q[bank][f][k], len,
                           m.out_shift[bank][8 * f + k], &t->wi[bank][k], &t->wq[bank][k], 0, 0);
    }
}

static void wk_sample_word(int f, unsigned long long cycle, int x[4])
{
    for (int l = 0; l < 4; l++) {
        uint64_t n = 4 * (uint64_t)cycle + (uint64_t)l;
        if (sample_drawn(f, n))
            x[l] = sx.ring[f][n % RING];
        else
            noise_sample(f, n, &x[l]);
    }
}

/* TRIGGERS */
/* Banks a trigger of this round accepted in cycle c may take while the swap is
 * pending: the new one from R_swap on and once the round condition holds. */
static int bank_rule(uint64_t c, uint16_t round)
{
    int old = 1 << m.active, young = 1 << !m.active;
    (void)c;
    if (diff16(round, m.r_swap) >= 0)
        return young;
    if (m.old_rules && m.swap_due)
        return 3; /* the swap may have completed */
    return old;
}

/* The round condition is kept once it holds, also when a resynchronisation
 * then moves the window base more than half the round range. 2 while a
 * handover after a timer leaves it open. */
static int round_condition_open(uint64_t c)
{
    if (!m.pending)
        return 0;
    if (m.swap_x_known && c >= m.swap_x)
        return 1;
    return h_reached(c, m.r_swap);
}

static int round_condition(uint64_t c)
{
    return round_condition_open(c) == 1;
}

/* A trigger below R_swap accepted once the round condition holds, up to the
 * completion cycle, opens no window and gives records that are not classified */
static int swap_late_at(uint64_t c, uint16_t round)
{
    return !m.old_rules && !m.swap_window && round_condition(c) && diff16(round, m.r_swap) < 0;
}

static int bank_of(uint64_t c, uint16_t round)
{
    if (m.swap_window && !m.old_rules && c < m.swap_effect)
        return 1 << m.active;
    if (m.swap_window)
        return 3;
    if (m.pending)
        return bank_rule(c, round);
    return 1 << m.active;
}

typedef struct {
    uint16_t round;
    int raises; /* in range, it would raise the highest round */
    int late;   /* the trigger is swap-late once the window base reaches R_swap */
} trigger_arg_t;

static int trigger_outcome(uint16_t h, const void *arg)
{
    const trigger_arg_t *a = (const trigger_arg_t *)arg;
    int d = diff16(a->round, h);
    int k = d >= 32 ? 2 : (d >= 0 && a->raises);
    if (a->late && diff16(h, m.r_swap) >= 0)
        k |= 4;
    return k;
}

static int reach_outcome(uint16_t h, const void *arg)
{
    (void)arg;
    return diff16(h, m.r_swap) >= 0;
}

/* Window base at the acceptance of a trigger of this round in cycle c, with
 * the choices that a handover after a timer leaves: the trigger may find the
 * swap completed, swap-late or not, and far or in range. */
static uint16_t trigger_base(uint64_t c, uint16_t round, int enabled_tone)
{
    int raises = enabled_tone && (!m.highest_valid || diff16(round, m.highest) > 0);
    int late = !m.old_rules && !m.swap_window && m.pending && diff16(round, m.r_swap) < 0;
    if (late && m.swap_maybe && c > 0) {
        uint16_t before = h_choose(c - 1, reach_outcome, NULL);
        if (diff16(before, m.r_swap) >= 0) {
            if (!m.swap_x_known) {
                m.swap_x_known = 1;
                m.swap_x = c - 1;
            }
            m.swap_done_at = c - 1;
            m.swap_done_known = 1;
            m.swap_soft = 1;
            swap_complete();
            late = 0;
        }
    }
    trigger_arg_t arg = {round, raises, late && !(m.swap_x_known && c >= m.swap_x)};
    return h_choose(c, trigger_outcome, &arg);
}

static int wk_trigger(int f, unsigned long long cycle, int lane, int mask, int round,
                      int final_round, int prepared)
{
    if (f < 0 || f >= FL)
        return -1;
    int id = m.trig_next;
    m.trig_next = (m.trig_next + 1) % TRIGS;
    trig_t *t = &m.trig[id];
    memset(t, 0, sizeof(*t));
    t->used = 1;
    t->f = f;
    t->lane = lane & 3;
    t->mask = mask & 0xff;
    t->round = round & 0xffff;
    t->final_bit = final_round & 1;
    t->prepared = prepared & 3;
    t->acc = cycle;
    if (!m.old_rules && m.swap_effect_known && cycle == m.swap_effect)
        error("trigger accepted on feedline %d in cycle %llu, in which the SWAP write accepted "
              "in cycle %llu takes effect",
              f, cycle, (unsigned long long)m.swap_a);
    t->start = 4 * (uint64_t)cycle + (uint64_t)t->lane + (uint64_t)m.align[f];
    int enabled_tone = 0;
    for (int k = 0; k < TONES; k++)
        if (((t->mask >> k) & 1) && map_enabled(8 * f + k))
            enabled_tone = 1;
    uint16_t h = trigger_base(cycle, (uint16_t)t->round, enabled_tone);
    t->swap_late = swap_late_at(cycle, (uint16_t)t->round);
    t->overrun = t->start < m.end[f] || t->swap_late;
    int d = diff16((uint16_t)t->round, h);
    t->far = d >= 32;
    t->bank_mask = bank_of(cycle, (uint16_t)t->round);
    t->bank = t->bank_mask == 3 ? -1 : (t->bank_mask == 2);

    /* highest round: in range and at least one enabled tone */
    t->raises = d >= 0 && d < 32 && enabled_tone;
    if (t->raises) {
        if (!m.highest_valid || diff16((uint16_t)t->round, m.highest) > 0)
            m.highest = (uint16_t)t->round;
        m.highest_valid = 1;
        highest_note(cycle);
    }

    t->use_mask = t->swap_late ? 0 : t->bank_mask;
    int records = 0;
    for (int k = 0; k < TONES; k++)
        records += (t->mask >> k) & 1;
    if (!t->overrun) {
        uint64_t w = (uint64_t)m.decim[f] * (uint64_t)m.boxcars[f];
        m.end[f] = t->start + w;
        t->last_cycle = (t->start + w - 1) / 4;
        draw_window(f, t);
        for (int b = 0; b < 2; b++)
            if ((t->bank_mask >> b) & 1)
                window_result(f, t, b);
    }
    for (int b = 0; b < 2; b++) {
        if (!((t->use_mask >> b) & 1))
            continue;
        m.bank_acc[b] = cycle;
        m.bank_acc_valid[b] = 1;
        /* A window holds its bank until its last record enters the lane, or, with an empty
         * tone mask, until its result leaves the front end. */
        if (t->overrun)
            m.bank_ovr[b] += records;
        else if (records)
            m.bank_until[b] = umax(m.bank_until[b], t->last_cycle + ZQMA_FE_LATENCY +
                                                         JOIN_LATENCY + (uint64_t)(records - 1));
        else
            m.bank_until[b] = umax(m.bank_until[b], t->last_cycle + ZQMA_FE_LATENCY);
    }

    /* expander queue, taken in the next cycle */
    if (t->mask) {
        t->cls = t->overrun ? CLS_OVERRUN : CLS_WINDOW;
        int depth = t->cls == CLS_WINDOW ? EXP_WINDOW_DEPTH : EXP_OVERRUN_DEPTH;
        if (m.q_len[f][t->cls] >= depth)
            error("feedline %d: trigger accepted at %llu with its expander queue full (%d %s "
                  "triggers queued)",
                  f, cycle, m.q_len[f][t->cls], t->cls == CLS_WINDOW ? "window" : "OVERRUN");
        if (m.q_len[f][t->cls] < QUEUE) {
            m.queue[f][t->cls][(m.q_head[f][t->cls] + m.q_len[f][t->cls]) % QUEUE] = id;
            m.q_len[f][t->cls]++;
        }
    }
    return t->overrun;
}

/* RECORDS */
static int classifies(int status)
{
    return status != ZQM_ST_UNMAPPED && status != ZQM_ST_OVERRUN;
}

static void busy_mark(int f, uint64_t c)
{
    m.busy_tag[f][c % BUSY_RING] = c;
}

static int busy_at(int f, uint64_t c)
{
    return m.busy_tag[f][c % BUSY_RING] == c;
}

static void pend_push(int f, int id)
{
    if (m.pend_n[f] == PENDING) {
        error("feedline %d: more than %d feedback records awaited", f, PENDING);
        return;
    }
    m.pend[f][m.pend_n[f]++] = id;
}

static void fill_llr(rec_t *r)
{
    for (int b = 0; b < 2; b++) {
        r->llr[b] = 0;
        r->leak[b] = 0;
        if (!((r->bank_mask >> b) & 1) || r->erasure)
            continue;
        unsigned int words[12];
        if (wk_param_words(b, r->channel, words) != 0)
            error("channel %d classified with parameters of bank %d not written", r->channel, b);
        int leak = 0;
        r->llr[b] = zqm_classify(words, r->i[b], r->q[b], &leak);
        r->leak[b] = leak;
    }
}

/* entry of a record at its frame position */
static int rec_entry(const rec_t *r, int bank)
{
    if (r->status == ZQM_ST_OVERRUN)
        return zqm_measurement_entry(0, 1, 0);
    return zqm_measurement_entry(r->llr[bank], r->leak[bank], r->leak[bank]);
}

/* TAGGER */
static void item_push(const item_t *it)
{
    if (m.item_n == ITEMS) {
        error("model: more than %d rounds waiting for their frames", ITEMS);
        return;
    }
    m.items[(m.item_head + m.item_n) % ITEMS] = *it;
    m.item_n++;
}

static void close_round(round_t *rd, uint64_t lo, uint64_t hi)
{
    rd->state = R_CLOSED;
    rd->close_lo = lo;
    rd->close_hi = hi;
}

/* closed by its timer, which expired in one of the cycles still open */
static void close_by_timer(round_t *rd)
{
    close_round(rd, rd->expiry_lo - 1, rd->expiry_hi - 1);
    rd->by_timer = 1;
}

static void hand_over(uint16_t number, round_t *rd)
{
    item_t it;
    memset(&it, 0, sizeof(it));
    it.type = ITEM_ROUND;
    it.first = it.last = number;
    it.cycle = rd->hand_lo;
    it.final_bit = rd->kind_known && rd->final_bit;
    it.positions = expected_size(it.final_bit);
    for (int k = 0; k < CH; k++)
        it.rec[k] = rd->rec[k];
    item_push(&it);
    m.cnt[ZQM_CNT_TIMEOUT] += it.positions - rd->count;
    rd->state = R_HANDED;
    m.p_sched = rd->hand_lo;
    m.p_sched_hi = rd->hand_hi;
    m.p_soft = rd->soft;
    h_set(rd->hand_lo, rd->hand_hi, (uint16_t)(number + 1), rd->soft);
    m.p_hist = m.hist_n - 1;
}

/* Closed rounds leave the held range from the earliest cycle of their
 * handover; the window base keeps the cycles still open. */
static void finalize(uint64_t t)
{
    while (diff16(m.next_open, m.h) > 0) {
        schedule();
        round_t *rd = ROUND(m.h);
        if (rd->state != R_CLOSED || rd->hand_lo > t)
            break;
        hand_over(m.h, rd);
    }
}

/* A round stays open until the latest expiry of its timer, unless an entry
 * found it closed earlier. */
static void timers(uint64_t t)
{
    int held = diff16(m.next_open, m.h);
    for (int k = 0; k < held; k++) {
        round_t *rd = ROUND(m.h + k);
        if (rd->state == R_OPEN && rd->expiry_hi <= t)
            close_by_timer(rd);
    }
}

static void resync(uint64_t e, uint16_t y2)
{
    /* A held round whose handover may come by e + 4 is handed over before the
     * skip, or abandoned. The first way is the earliest handover. */
    while (diff16(m.next_open, m.h) > 0) {
        schedule();
        round_t *rd = ROUND(m.h);
        if ((rd->state != R_CLOSED && rd->state != R_OPEN) || rd->hand_lo > e + 4)
            break;
        change_t c = {-1, m.h, (uint16_t)(m.h + 1)};
        if (rd->hand_hi > e + 4 && choose(2)) {
            pin_after(&c, e + 4);
            break;
        }
        pin_by(&c, e + 4);
        schedule();
        hand_over(m.h, rd);
    }
    uint16_t first = m.h;
    int held = diff16(m.next_open, m.h);
    for (int k = 0; k < held; k++) {
        round_t *rd = ROUND((uint16_t)(m.h + k));
        rd->state = R_ABANDONED;
        for (int p = 0; p < CH; p++) {
            if (rd->rec[p] < 0)
                continue;
            /* every record of an abandoned round is discarded once, before or after the
             * skip report */
            m.cnt[ZQM_CNT_DISCARDED]++;
        }
    }
    item_t it;
    memset(&it, 0, sizeof(it));
    it.type = ITEM_SKIP;
    it.first = first;
    it.last = y2;
    it.cycle = e + HAND_DELAY;
    item_push(&it);
    m.cnt[ZQM_CNT_RESYNC]++;
    m.cnt[ZQM_CNT_SKIPPED_ROUNDS] += diff16(y2, first) + 1;
    for (int k = 0; k < m.hist_n; k++)
        if (m.hist_hi[k] > e + 4)
            m.hist_hi[k] = umax(m.hist_cycle[k], e + 4);
    h_set(e + 4, e + 4, (uint16_t)(y2 + 1), 0);
    m.p_hist = -1;
    m.p_soft = 0;
    m.next_open = (uint16_t)(y2 + 1);
    m.p_sched = e + 5;
    m.p_sched_hi = e + 5;
    m.highest = y2;
    m.highest_valid = 1;
    highest_note(e);
    memmove(&m.resync_e[1], &m.resync_e[0], 3 * sizeof(uint64_t));
    m.resync_e[0] = e;
    if (m.resync_n < 4)
        m.resync_n++;
    pending_clear();
    m.gen = (m.gen + 1) & 0xfff;
}

static void open_to(uint64_t t, uint16_t round)
{
    while (diff16(round, m.next_open) >= 0) {
        round_t *rd = ROUND(m.next_open);
        memset(rd, 0, sizeof(*rd));
        for (int p = 0; p < CH; p++)
            rd->rec[p] = -1;
        rd->state = R_OPEN;
        rd->opened = t;
        rd->expiry_hi = t + m.timeout + TIMER_SPREAD;
        rd->expiry_lo = umin(t + m.timeout + (uint64_t)m.timer_delay, rd->expiry_hi);
        rd->pin_lo = 0;
        rd->pin_hi = NEVER;
        m.next_open++;
    }
}

/* the first mapped tone of the trigger's mask */
static int lead_entry(const trig_t *tr, int tone)
{
    for (int k = 0; k < tone; k++)
        if (((tr->mask >> k) & 1) && map_enabled(8 * tr->f + k))
            return 0;
    return map_enabled(8 * tr->f + tone);
}

typedef struct {
    uint16_t round;
    int far, channel, overrun;
} entry_arg_t;

/* 0 LATE, 1 in range, 2 OUT_OF_RANGE. A round that the channel has not
 * reached gives LATE in range too when it is closed, and when its timer may
 * have closed it the in-range entry keeps both outcomes, so LATE is one of
 * them. An OVERRUN entry shows OVERRUN either way, and LATE and DUPLICATE
 * differ for it only in the count of stray lead entries, which the model
 * takes from the in-range status. */
static int entry_outcome(uint16_t h, const void *arg)
{
    const entry_arg_t *a = (const entry_arg_t *)arg;
    int d = diff16(a->round, h);
    if (a->far || d >= 32)
        return 2;
    if (a->overrun)
        return 1;
    if (diff16(a->round, m.next_open) < 0) {
        const round_t *rd = ROUND(a->round);
        if (!((rd->arrived >> a->channel) & 1))
            return rd->state == R_OPEN ? 1 : 0;
    }
    return d < 0 ? 0 : 1;
}

static void tag_entry(uint64_t t, trig_t *tr, int tone)
{
    int ch = 8 * tr->f + tone;
    int id = m.rec_next;
    m.rec_next = (m.rec_next + 1) % RECS;
    rec_t *r = &m.recs[id];
    memset(r, 0, sizeof(*r));
    r->valid = 1;
    r->f = tr->f;
    r->trig = (int)(tr - m.trig);
    r->tone = tone;
    r->channel = ch;
    r->qubit = m.map[ch] & 0xff;
    r->round = tr->round;
    r->prepared = tr->prepared;
    r->final_bit = tr->final_bit;
    r->shot = m.shots++;
    r->ts = tr->start;
    r->grant = t;
    r->bank_mask = tr->bank_mask;
    r->round_gen = m.gen;
    for (int b = 0; b < 2; b++) {
        r->i[b] = tr->overrun ? 0 : tr->wi[b][tone];
        r->q[b] = tr->overrun ? 0 : tr->wq[b][tone];
    }

    uint16_t round = (uint16_t)tr->round;
    int status;
    int mapped = map_enabled(ch);
    if (!mapped) {
        status = ZQM_ST_UNMAPPED;
    } else {
        entry_arg_t arg = {round, tr->far, ch, tr->overrun && !tr->swap_late};
        uint16_t h = h_choose(t + 3, entry_outcome, &arg);
        int d = diff16(round, h);
        if (tr->far || d >= 32) {
            status = ZQM_ST_OUT_OF_RANGE;
            if (m.old_rules) {
                if (m.oor_armed && (diff16(round, m.oor_y1) == 0 || diff16(round, m.oor_y1) == 1) &&
                    d >= 0)
                    resync(t, round);
                else {
                    m.oor_armed = 1;
                    m.oor_y1 = round;
                }
            } else if (lead_entry(tr, tone)) {
                int g = tr->f;
                int step = diff16(round, m.group_y1[g]);
                if (m.group_pending[g] && (step == 0 || step == 1) && d >= 32)
                    resync(t, round);
                else {
                    m.group_pending[g] = 1;
                    m.group_y1[g] = round;
                }
            }
        } else if (d < 0) {
            status = ZQM_ST_LATE;
            pending_clear();
        } else {
            pending_clear();
            open_to(t, round);
            int held = diff16(m.next_open, m.h);
            for (int k = 0; k < held; k++) {
                uint16_t number = (uint16_t)(m.h + k);
                round_t *o = ROUND(number);
                if (o->state != R_OPEN || diff16(round, number) < 16)
                    continue;
                /* its timer may have closed it before */
                if (o->expiry_lo <= t) {
                    close_round(o, o->expiry_lo - 1, t);
                    o->by_timer = 1;
                } else {
                    close_round(o, t, t);
                }
            }
            round_t *rd = ROUND(round);
            int bit_arrived = (rd->arrived >> ch) & 1;
            /* Inside the timer's interval the entry may find the round closed or
             * open. The first way is the earliest expiry. An OVERRUN entry shows
             * OVERRUN and leaves an erasure at its position either way, so only
             * CNT_TIMEOUT at the end would tell the two apart. Such entries come
             * in runs of up to eight, so rather than keep a state for each, the
             * model takes the round as open and lets the count be higher. */
            uint64_t expiry_lo = rd->expiry_lo;
            int overrun_meet = 0;
            if (rd->state == R_OPEN && rd->expiry_lo <= t && !bit_arrived) {
                if (tr->overrun && !tr->swap_late) {
                    overrun_meet = 1;
                    rd->expiry_lo = t + 1;
                } else if (choose(2) == 0) {
                    rd->expiry_hi = t;
                    close_by_timer(rd);
                } else {
                    rd->expiry_lo = t + 1;
                }
            }
            if (rd->state != R_OPEN) {
                status = bit_arrived ? ZQM_ST_DUPLICATE : ZQM_ST_LATE;
            } else {
                if (!rd->kind_known) {
                    rd->kind_known = 1;
                    rd->final_bit = tr->final_bit;
                }
                if (!rd->final_bit && map_role(ch))
                    status = ZQM_ST_EXTRA;
                else if (bit_arrived)
                    status = ZQM_ST_DUPLICATE;
                else {
                    status = ZQM_ST_NORMAL;
                    rd->arrived |= 1u << ch;
                    rd->count++;
                    rd->rec[position_of(ch)] = id;
                    r->in_frame = 1;
                    if (rd->count == expected_size(rd->final_bit))
                        close_round(rd, t, t);
                    if (overrun_meet) {
                        m.timeout_slack++;
                        if (rd->state == R_CLOSED) {
                            rd->close_lo = expiry_lo - 1;
                            rd->by_timer = 1;
                        }
                    }
                }
            }
        }
        if (lead_entry(tr, tone))
            stray_lead(tr->f, t, status == ZQM_ST_LATE || status == ZQM_ST_OUT_OF_RANGE);
        if (tr->overrun && !tr->swap_late)
            status = ZQM_ST_OVERRUN;
    }
    r->status = status;
    r->swap_late = tr->swap_late;
    r->erasure = !classifies(status) || tr->swap_late;
    fill_llr(r);

    r->position = tr->records;
    if (tr->cls == CLS_WINDOW) {
        r->fb = tr->last_cycle + ZQMA_FB_LATENCY + (uint64_t)tr->records;
        busy_mark(tr->f, r->fb - LANE_LATENCY - 1);
        pend_push(tr->f, id);
    } else {
        int f = tr->f;
        if (m.ovr_n[f] < PENDING) {
            m.ovr[f][(m.ovr_head[f] + m.ovr_n[f]) % PENDING] = id;
            m.ovr_n[f]++;
        }
    }
    tr->records++;
}

/* EXPANDER */
/* An OVERRUN head takes part only while fewer than JOIN_OVERRUN_DEPTH entries of its
 * feedline are granted and not yet in the lane, which is what the OVERRUN record queue
 * holds before this cycle's grant and lane entries. */
static int eligible(int f, int cls, uint64_t c)
{
    if (!m.q_len[f][cls])
        return 0;
    const trig_t *t = &m.trig[m.queue[f][cls][m.q_head[f][cls]]];
    if (t->acc + 2 > c)
        return 0;
    if (cls == CLS_OVERRUN && m.ovr_n[f] >= JOIN_OVERRUN_DEPTH) {
        m.held_credit++;
        return 0;
    }
    return 1;
}

static void grant(uint64_t c)
{
    for (int cls = 0; cls < 2; cls++) {
        for (int k = 1; k <= FL; k++) {
            int f = (m.pointer[cls] + k) % FL;
            if (!eligible(f, cls, c))
                continue;
            m.pointer[cls] = f;
            trig_t *t = &m.trig[m.queue[f][cls][m.q_head[f][cls]]];
            int tone = t->next_tone;
            while (tone < TONES && !((t->mask >> tone) & 1))
                tone++;
            tag_entry(c, t, tone);
            tone++;
            while (tone < TONES && !((t->mask >> tone) & 1))
                tone++;
            t->next_tone = tone;
            if (tone >= TONES) {
                m.q_head[f][cls] = (m.q_head[f][cls] + 1) % QUEUE;
                m.q_len[f][cls]--;
            }
            return;
        }
    }
}

/* OVERRUN RECORDS INTO THEIR LANES */
static int lane_entered(int f, uint64_t c)
{
    return m.lane_tag[f][c % LANE_RING] == c;
}

/* Records of lane f that entered it before cycle c and had not left the merge before c */
static long long occupancy(int f)
{
    return m.lane_in[f] - m.merge_gone[f];
}

static void place_overruns(uint64_t c)
{
    for (int f = 0; f < FL; f++) {
        if (!m.ovr_n[f] || busy_at(f, c))
            continue;
        rec_t *r = &m.recs[m.ovr[f][m.ovr_head[f]]];
        if (r->grant + TAGGER_LATENCY + 2 > c)
            continue;
        if (occupancy(f) >= MERGE_OVERRUN_LIMIT) {
            m.held_room++;
            continue;
        }
        m.lane_tag[f][c % LANE_RING] = c;
        r->fb = c + LANE_LATENCY + 1;
        for (int b = 0; b < 2; b++)
            if ((m.trig[r->trig].use_mask >> b) & 1)
                m.bank_ovr[b]--;
        pend_push(f, m.ovr[f][m.ovr_head[f]]);
        m.ovr_head[f] = (m.ovr_head[f] + 1) % PENDING;
        m.ovr_n[f]--;
    }
}

/* Lane entries of cycle c, then the merge in c. A record is in its FIFO from its
 * feedback cycle, and the record granted in c leaves the merge in c + 1. */
static void merge_step(uint64_t c)
{
    for (int f = 0; f < FL; f++) {
        if (busy_at(f, c))
            m.lane_tag[f][c % LANE_RING] = c;
        if (lane_entered(f, c))
            m.lane_in[f]++;
        if (c >= LANE_LATENCY + 1 && lane_entered(f, c - LANE_LATENCY - 1)) {
            m.merge_n[f]++;
            if (m.merge_n[f] > m.merge_most[f])
                m.merge_most[f] = m.merge_n[f];
            if (m.merge_n[f] > QUEUE_MERGE)
                error("merge FIFO of lane %d holds %d records in cycle %llu", f, m.merge_n[f],
                      (unsigned long long)c);
        }
    }
    if (m.merge_hold >= 0)
        m.merge_gone[m.merge_hold]++;
    m.merge_leaving = m.merge_hold;
    m.merge_hold = -1;
    for (int k = 1; k <= FL; k++) {
        int f = (m.merge_last + k) % FL;
        if (!m.merge_n[f])
            continue;
        m.merge_n[f]--;
        m.merge_last = f;
        m.merge_hold = f;
        break;
    }
}

static void wk_step(unsigned long long cycle)
{
    if (!ensure_alloc())
        return;
    if (m.stepped && cycle != m.now + 1)
        error("model stepped from cycle %llu to %llu", (unsigned long long)m.now, cycle);
    m.now = cycle;
    m.stepped = 1;
    for (int f = 0; f < FL; f++)
        m.room[f] = m.q_len[f][CLS_WINDOW] < EXP_WINDOW_DEPTH &&
                    m.q_len[f][CLS_OVERRUN] < EXP_OVERRUN_DEPTH;
    timers(cycle);
    finalize(cycle + 4);
    grant(cycle);
    place_overruns(cycle);
    merge_step(cycle);
    swap_advance(cycle);
    if (m.swap_window && !m.old_rules && cycle == m.swap_effect)
        swap_take_effect(cycle);
}

/* Room in both expander queues of feedline f, counting the trigger taken in
 * this cycle and not the grants of this cycle */
static int wk_room(int f)
{
    return f >= 0 && f < FL && m.room[f];
}

/* FEEDBACK */
static int check_field(const char *where, const char *name, long long dut, long long model)
{
    if (dut == model)
        return 0;
    return error("%s: %s %lld, model %lld", where, name, dut, model);
}

static int wk_feedback(int f, unsigned long long cycle, int valid, int channel, int qubit,
                       int round, unsigned int shot, unsigned long long timestamp, int status,
                       int llr, int hard, int leak, int erasure, int bank)
{
    int before = m.errors;
    int found = -1;
    for (int k = 0; k < m.pend_n[f]; k++) {
        rec_t *r = &m.recs[m.pend[f][k]];
        if (r->fb < cycle) {
            error("fb_o[%d]: no record in cycle %llu for channel %d round %d shot %u status %d "
                  "(trigger accepted in cycle %llu)",
                  f, (unsigned long long)r->fb, r->channel, r->round, r->shot, r->status,
                  (unsigned long long)m.trig[r->trig].acc);
            m.pend[f][k] = m.pend[f][--m.pend_n[f]];
            k--;
        } else if (r->fb == cycle) {
            found = k;
        }
    }
    if (!valid) {
        return m.errors - before;
    }
    m.last_rec = -1;
    if (found < 0) {
        error("fb_o[%d]: unexpected record in cycle %llu, channel %d round %d shot %u status %d",
              f, cycle, channel, round, shot, status);
        return m.errors - before;
    }
    int id = m.pend[f][found];
    m.pend[f][found] = m.pend[f][--m.pend_n[f]];
    rec_t *r = &m.recs[id];
    trig_t *t = &m.trig[r->trig];
    char where[160];
    snprintf(where, sizeof(where), "fb_o[%d] cycle %llu channel %d round %d shot %u", f, cycle,
             r->channel, r->round, r->shot);

    int b;
    if (t->bank >= 0)
        b = t->bank;
    else {
        b = t->bank = bank & 1; /* either bank is allowed: the DUT's choice holds from now on */
        t->bank_open = 1;
    }
    if (t->bank_open)
        m.bank_open_records++;
    check_field(where, "channel", channel, r->channel);
    check_field(where, "qubit", qubit, r->qubit);
    check_field(where, "round", round, r->round);
    check_field(where, "shot", shot, r->shot);
    check_field(where, "timestamp", (long long)timestamp, (long long)r->ts);
    check_field(where, "status", status, r->status);
    check_field(where, "bank", bank, b);
    check_field(where, "erasure", erasure, r->erasure);
    check_field(where, "llr", llr, r->llr[b]);
    check_field(where, "hard", hard, r->llr[b] < 0);
    check_field(where, "leak", leak, r->leak[b]);
    if (r->status == ZQM_ST_OVERRUN && cycle > t->acc + ZQMA_OVERRUN_FB_BOUND)
        error("%s: OVERRUN record %llu cycles after its trigger", where, cycle - t->acc);

    if (!r->erasure) {
        unsigned int words[12];
        wk_param_words(b, r->channel, words);
        m.accuracy_checked++;
        if (zqm_accuracy_check(words, r->i[b], r->q[b], llr) != 0) {
            m.accuracy_miss++;
            error("%s: LLR %d outside one LSB of the double model (I %d Q %d)", where, llr,
                  r->i[b], r->q[b]);
        }
        if (r->leak[b])
            m.cnt[ZQM_CNT_LEAK]++;
    }
    switch (r->status) {
    case ZQM_ST_DUPLICATE:
        m.cnt[ZQM_CNT_DUPLICATE]++;
        break;
    case ZQM_ST_LATE:
        m.cnt[ZQM_CNT_LATE]++;
        break;
    case ZQM_ST_OUT_OF_RANGE:
        m.cnt[ZQM_CNT_OUT_OF_RANGE]++;
        break;
    case ZQM_ST_UNMAPPED:
        m.cnt[ZQM_CNT_UNMAPPED]++;
        break;
    case ZQM_ST_EXTRA:
        m.cnt[ZQM_CNT_EXTRA]++;
        break;
    case ZQM_ST_OVERRUN:
        m.cnt[ZQM_CNT_OVERRUN]++;
        break;
    default:
        break;
    }
    m.status_tally[r->status & 7]++;
    m.fb_seen++;
    r->seen = 1;
    m.last_rec = id;
    return m.errors - before;
}

static int wk_expected(int f, unsigned long long cycle, int *channel, int *round,
                       unsigned int *shot, unsigned long long *timestamp, int *status, int *llr,
                       int *leak, int *bank)
{
    for (int k = 0; k < m.pend_n[f]; k++) {
        const rec_t *r = &m.recs[m.pend[f][k]];
        if (r->fb != cycle)
            continue;
        int b = m.trig[r->trig].bank < 0 ? 0 : m.trig[r->trig].bank;
        *channel = r->channel;
        *round = r->round;
        *shot = r->shot;
        *timestamp = r->ts;
        *status = r->status;
        *llr = r->llr[b];
        *leak = r->leak[b];
        *bank = b;
        return 1;
    }
    return 0;
}

static int wk_last_record(int *channel, int *i, int *q, int *prepared, int *bank)
{
    if (m.last_rec < 0)
        return -1;
    const rec_t *r = &m.recs[m.last_rec];
    int b = m.trig[r->trig].bank < 0 ? 0 : m.trig[r->trig].bank;
    *channel = r->channel;
    *i = r->i[b];
    *q = r->q[b];
    *prepared = r->prepared;
    *bank = b;
    return 0;
}

static int wk_last_timing(int *overrun, unsigned long long *accepted,
                          unsigned long long *last_cycle, int *position)
{
    if (m.last_rec < 0)
        return -1;
    const rec_t *r = &m.recs[m.last_rec];
    const trig_t *t = &m.trig[r->trig];
    *overrun = t->overrun;
    *accepted = t->acc;
    *last_cycle = t->last_cycle;
    *position = r->position;
    return 0;
}

static int wk_last_generation(int *bank_open)
{
    if (m.last_rec < 0)
        return -1;
    const rec_t *r = &m.recs[m.last_rec];
    *bank_open = m.trig[r->trig].bank_open;
    return r->round_gen;
}

/* FRAMES */
static int rec_bank(const rec_t *r)
{
    int b = m.trig[r->trig].bank;
    return b < 0 ? 0 : b;
}

static void check_frame(uint64_t cycle)
{
    uint64_t beat0 = m.beat_data[0];
    int kind = (int)(beat0 & 3);
    int count = (int)((beat0 >> 2) & 0x1ff);
    int reserved = (int)((beat0 >> 11) & 0x1f);
    uint16_t round = (uint16_t)(beat0 >> 16);
    if (reserved)
        error("frame header 0x%08llx: reserved bits set", (unsigned long long)(beat0 & 0xffffffffu));
    if (!m.item_n) {
        error("frame kind %d round %d in cycle %llu: no round handed over", kind, round, cycle);
        return;
    }
    item_t *head = &m.items[m.item_head];
    if (kind == 2) {
        uint16_t last = (uint16_t)(beat0 >> 32);
        int rounds = (int)((beat0 >> 48) & 0xffff);
        if (count != 0 || m.beat_n != 1)
            error("gap frame %d: count %d, %d beats", round, count, m.beat_n);
        if (round != head->first)
            error("gap frame names rounds %d to %d, next round to leave is %d", round, last,
                  head->first);
        long long total = 0;
        int dropped = 0;
        while (m.item_n) {
            item_t *it = &m.items[m.item_head];
            if (diff16(it->last, last) > 0 || diff16(it->first, round) < 0)
                break;
            total += it->type == ITEM_SKIP ? diff16(it->last, it->first) + 1 : 1;
            if (it->type == ITEM_ROUND) {
                dropped++;
                /* DEPTH rule: more than DEPTH rounds in the queue with the head, so at least
                 * DEPTH handed over behind it by the time the gap frame leaves */
                int behind = 0;
                for (int k = 1; k < m.item_n; k++)
                    if (m.items[(m.item_head + k) % ITEMS].cycle <= cycle)
                        behind++;
                if (behind < (int)m.depth)
                    error("round %d dropped with %d rounds or ranges handed over behind it by "
                          "cycle %llu, DEPTH %u",
                          it->first, behind, cycle, m.depth);
                /* A full queue drops its head waiting or not, in the cycle its 31st entry
                 * comes in (21 cycles after the handover of the 30th round behind the
                 * head); records that reach the assembler from then on are discarded. The
                 * feedback cycle stands in for the arrival, which the merge delays. */
                int full = m.item_n > QUEUE_ENTRIES - 2;
                uint64_t fill =
                    full ? m.items[(m.item_head + QUEUE_ENTRIES - 2) % ITEMS].cycle + 21 : 0;
                for (int p = 0; p < CH; p++) {
                    if (it->rec[p] < 0)
                        continue;
                    const rec_t *r = &m.recs[it->rec[p]];
                    if (!full) {
                        if (!r->seen)
                            error("round %d dropped before its record at position %d was on "
                                  "the feedback port", it->first, p);
                    } else if (!r->seen || r->fb > fill + 4) {
                        m.cnt[ZQM_CNT_DISCARDED]++;
                    } else if (r->fb + DISCARD_SLACK >= fill) {
                        m.discard_hi++;
                    }
                }
            }
            int was_last = it->last == last;
            m.item_head = (m.item_head + 1) % ITEMS;
            m.item_n--;
            if (was_last)
                break;
        }
        long long want = total > 65535 ? 65535 : total;
        if (rounds != want)
            error("gap frame %d to %d counts %d rounds, model %lld", round, last, rounds, want);
        m.cnt[ZQM_CNT_DROPPED_ROUNDS] += dropped;
        m.cnt[ZQM_CNT_GAP_FRAMES]++;
        m.gaps_seen++;
        erase_prev();
        return;
    }
    if (head->type != ITEM_ROUND || head->first != round) {
        error("frame kind %d round %d in cycle %llu: next to leave is %s %d", kind, round, cycle,
              head->type == ITEM_SKIP ? "the skipped range from" : "round", head->first);
        m.item_head = (m.item_head + 1) % ITEMS;
        m.item_n--;
        return;
    }
    int want_kind = head->final_bit ? 1 : 0;
    if (kind != want_kind || count != head->positions)
        error("frame round %d: kind %d with %d entries, model kind %d with %d", round, kind,
              count, want_kind, head->positions);
    int beats = (count + 2 + 3) / 4;
    if (m.beat_n != beats)
        error("frame round %d: %d beats, %d expected", round, m.beat_n, beats);
    for (int e = 0; e < head->positions && e < count; e++) {
        int place = e + 2;
        if (place / 4 >= m.beat_n)
            break;
        int got = (int)((m.beat_data[place / 4] >> (16 * (place % 4))) & 0xffff);
        int meas;
        if (head->rec[e] >= 0) {
            const rec_t *r = &m.recs[head->rec[e]];
            if (!r->seen)
                error("frame round %d left before its record at position %d was on the feedback "
                      "port", round, e);
            meas = rec_entry(r, rec_bank(r));
        } else {
            meas = zqm_measurement_entry(0, 1, 0);
        }
        int want;
        if (e < m.check_count) {
            int v = (int)(int8_t)(meas & 0xff);
            int er = (meas >> 8) & 1;
            want = zqm_detector_entry(v, er, (meas >> 9) & 1, m.prev_value[e], m.prev_erased[e]);
            m.prev_value[e] = er ? 0 : v;
            m.prev_erased[e] = er;
        } else {
            want = meas;
        }
        if (got != want)
            error("frame round %d entry %d: 0x%04x, model 0x%04x", round, e, got, want);
    }
    for (int place = count + 2; place < 4 * m.beat_n; place++) {
        int got = (int)((m.beat_data[place / 4] >> (16 * (place % 4))) & 0xffff);
        if (got)
            error("frame round %d: unused place %d is 0x%04x", round, place, got);
    }
    if (head->final_bit)
        erase_prev();
    m.cnt[ZQM_CNT_FRAMES]++;
    m.frames_seen++;
    m.item_head = (m.item_head + 1) % ITEMS;
    m.item_n--;
}

static int wk_beat(unsigned long long cycle, unsigned long long tdata, int tlast)
{
    int before = m.errors;
    if (m.beat_n < 80)
        m.beat_data[m.beat_n++] = tdata;
    int kind = (int)(m.beat_data[0] & 3);
    int count = (int)((m.beat_data[0] >> 2) & 0x1ff);
    int beats = kind == 2 ? 1 : (count + 5) / 4;
    if (tlast || m.beat_n >= beats || m.beat_n >= 80) {
        if (!tlast)
            error("frame round %d: no tlast on beat %d of %d", (int)((m.beat_data[0] >> 16) & 0xffff),
                  m.beat_n - 1, beats);
        check_frame(cycle);
        m.beat_n = 0;
    }
    return m.errors - before;
}

/* END OF TEST */
static int wk_outstanding(void)
{
    int n = 0;
    for (int f = 0; f < FL; f++)
        n += m.pend_n[f] + m.ovr_n[f] + m.q_len[f][0] + m.q_len[f][1];
    return n;
}

static int wk_frames_left(void)
{
    return m.item_n + diff16(m.next_open, m.h);
}

static long long wk_counter(int index, long long *hi)
{
    if (index < 0 || index >= ZQMA_COUNTERS) {
        *hi = -1;
        return -1;
    }
    *hi = m.cnt[index];
    if (index == ZQM_CNT_DISCARDED)
        *hi += m.discard_hi;
    if (index == ZQM_CNT_TIMEOUT)
        *hi += m.timeout_slack;
    return m.cnt[index];
}

static int wk_check_run(void)
{
    int before = m.errors;
    for (int f = 0; f < FL; f++) {
        for (int k = 0; k < m.pend_n[f]; k++) {
            const rec_t *r = &m.recs[m.pend[f][k]];
            error("fb_o[%d]: record of channel %d round %d shot %u (cycle %llu) never seen", f,
                  r->channel, r->round, r->shot, (unsigned long long)r->fb);
        }
        m.pend_n[f] = 0;
        if (m.ovr_n[f] || m.q_len[f][0] || m.q_len[f][1])
            error("feedline %d: entries still queued in the model", f);
    }
    if (m.item_n)
        error("%d rounds or skipped ranges never left the block, the next one %d", m.item_n,
              m.items[m.item_head].first);
    if (diff16(m.next_open, m.h) > 0)
        error("%d rounds still held, from round %d", diff16(m.next_open, m.h), m.h);
    return m.errors - before;
}

static int wk_finish(void)
{
    return wk_check_run();
}

static void wk_summary(void)
{
    printf("model: %lld records (normal %lld, duplicate %lld, late %lld, out of range %lld, "
           "unmapped %lld, extra %lld, overrun %lld), %lld frames, %lld gap frames, "
           "%lld accuracy checks with %lld misses, %lld records whose bank the rules left "
           "open, swap completion seen up to %lld cycles after the rule allows it, up to %d "
           "outcomes of the timer's interval open at once, merge FIFOs up to %d %d %d %d "
           "records, OVERRUN records held %lld cycles for room and %lld for credit, %d "
           "errors\n",
           m.fb_seen, m.status_tally[0], m.status_tally[1], m.status_tally[2], m.status_tally[3],
           m.status_tally[4], m.status_tally[5], m.status_tally[6], m.frames_seen, m.gaps_seen,
           m.accuracy_checked, m.accuracy_miss, m.bank_open_records, m.swap_lag, worlds_most,
           m.merge_most[0], m.merge_most[1], m.merge_most[2], m.merge_most[3], m.held_room,
           m.held_credit, g.errors);
}

/* WORLDS */
/* A world keeps a snapshot of itself before a call only while a choice of the
 * timer's interval can come up in it: a round inside its interval, or a
 * handover whose cycle is still open. */
static int world_open(uint64_t now)
{
    if (m.swap_maybe)
        return 1;
    for (int k = m.hist_n - 1; k >= 0 && k >= m.hist_n - 40; k--)
        if (m.hist_hi[k] > m.hist_cycle[k] && m.hist_hi[k] + 2 > now)
            return 1;
    schedule();
    int held = diff16(m.next_open, m.h);
    for (int k = 0; k < held; k++) {
        const round_t *rd = ROUND(m.h + k);
        if (rd->state == R_OPEN && rd->expiry_lo <= now + 1)
            return 1;
        if (rd->state == R_CLOSED && rd->hand_hi > rd->hand_lo)
            return 1;
    }
    return 0;
}

static void call_begin(void)
{
    ensure_alloc();
    for (int i = 0; i < worlds; i++) {
        model_t *w = world[i];
        w->msg_n = 0;
        w->choice_n = 0;
        w->forced_n = 0;
        w->snapshot = 0;
        w->err_base = w->errors;
    }
    W = world[0];
}

/* Keeps the worlds with the fewest new errors and reports those of the first.
 * Returns the errors reported. */
static int call_end(void)
{
    int best = -1;
    for (int i = 0; i < worlds; i++) {
        int e = world[i]->errors - world[i]->err_base;
        if (best < 0 || e < best)
            best = e;
    }
    int n = 0;
    for (int i = 0; i < worlds; i++) {
        if (world[i]->errors - world[i]->err_base == best)
            world[n++] = world[i];
        else
            world_free(world[i]);
    }
    worlds = n;
    if (worlds > worlds_most)
        worlds_most = worlds;
    W = world[0];
    if (best > 0) {
        for (int k = 0; k < m.msg_n; k++)
            if (g.verbose)
                fprintf(stderr, "%s\n", m.msg[k]);
        if (m.errors - m.err_base > m.msg_n && g.verbose)
            fprintf(stderr, "zqma [%llu]: %d more errors\n", (unsigned long long)m.now,
                    m.errors - m.err_base - m.msg_n);
        g.errors += best;
        snprintf(g.last_error, sizeof(g.last_error), "%s", m.last_error);
    }
    return best;
}

typedef void (*world_call_t)(const void *arg);

/* Runs a call that can meet a choice in every world. A world with a snapshot
 * replays the call from it once for every other way of every choice made. */
static int call_choosing(world_call_t call, const void *arg, uint64_t now)
{
    static model_t *out[WORLDS];
    static int forced[4 * WORLDS][CHOICES + 1], forced_len[4 * WORLDS];
    int out_n = 0, lost = 0;
    call_begin();
    for (int i = 0; i < worlds; i++) {
        W = world[i];
        model_t *snap = NULL;
        if (world_open(now)) {
            snap = world_copy(W);
            if (!snap) {
                error("model: no memory for a snapshot");
            } else {
                snap->snapshot = 1;
                W->snapshot = 1;
            }
        }
        call(arg);
        out[out_n++] = W;
        if (!snap)
            continue;
        int jobs = 0;
        for (model_t *done = W;;) {
            for (int k = done ? done->forced_n : 0; done && k < done->choice_n; k++)
                for (int way = 1; way < done->choice_ways[k]; way++) {
                    if (jobs == 4 * WORLDS) {
                        lost++;
                        continue;
                    }
                    memcpy(forced[jobs], done->choice, (size_t)k * sizeof(int));
                    forced[jobs][k] = way;
                    forced_len[jobs++] = k + 1;
                }
            done = NULL;
            if (!jobs)
                break;
            jobs--;
            if (out_n == WORLDS) {
                lost++;
                continue;
            }
            model_t *w = world_copy(snap);
            if (!w) {
                lost++;
                continue;
            }
            memcpy(w->forced, forced[jobs], (size_t)forced_len[jobs] * sizeof(int));
            w->forced_n = forced_len[jobs];
            W = w;
            call(arg);
            out[out_n++] = w;
            done = w;
        }
        world_free(snap);
    }
    memcpy(world, out, (size_t)out_n * sizeof(model_t *));
    worlds = out_n;
    if (lost) {
        for (int i = 0; i < worlds; i++) {
            W = world[i];
            error("model: more than %d outcomes of the timer's interval open at once", WORLDS);
        }
    }
    return call_end();
}

#define EACH(...)                                                                            \
    do {                                                                                     \
        call_begin();                                                                        \
        for (int each_ = 0; each_ < worlds; each_++) {                                       \
            W = world[each_];                                                                \
            __VA_ARGS__;                                                                     \
        }                                                                                    \
    } while (0)

/* read from the first world */
#define FIRST() (ensure_alloc(), W = world[0])

/* Drops the outcomes that disagree with what a port showed, if any outcome
 * agrees, and keeps them all when none does. Returns whether one agreed. */
static int keep_agreeing(int (*agrees)(const void *arg), void (*report)(const void *arg),
                         const void *arg)
{
    int agree = 0;
    ensure_alloc();
    for (int i = 0; i < worlds && !agree; i++) {
        W = world[i];
        agree = agrees(arg);
    }
    if (agree) {
        EACH(if (!agrees(arg)) report(arg));
        call_end();
    }
    FIRST();
    return agree;
}

/* PUBLIC INTERFACE */
void zqma_reset(void)
{
    ensure_alloc();
    for (int i = 1; i < worlds; i++)
        world_free(world[i]);
    worlds = 1;
    W = world[0];
    m.choice_n = m.forced_n = m.snapshot = 0;
    wk_reset();
}

void zqma_set_verbose(int verbose)
{
    g.verbose = verbose;
}

int zqma_errors(void)
{
    return g.errors;
}

const char *zqma_last_error(void)
{
    return g.last_error;
}

void zqma_set_timer_delay(int delay)
{
    EACH(wk_set_timer_delay(delay));
    call_end();
}

void zqma_set_old_rules(int old_rules)
{
    EACH(wk_set_old_rules(old_rules));
    call_end();
}

void zqma_gen_noise(unsigned long long seed, double gain, double noise)
{
    wk_gen_noise(seed, gain, noise);
}

int zqma_write_map(int channel, unsigned int word)
{
    int r = 0;
    EACH(r = wk_write_map(channel, word));
    call_end();
    return r;
}

int zqma_map_collides(int channel, unsigned int word)
{
    FIRST();
    return wk_map_collides(channel, word);
}

int zqma_enable_allowed(void)
{
    FIRST();
    return wk_enable_allowed();
}

int zqma_write_feedline(int f, unsigned int word)
{
    int r = 0;
    EACH(r = wk_write_feedline(f, word));
    call_end();
    return r;
}

int zqma_write_timeout(unsigned int value)
{
    int r = 0;
    EACH(r = wk_write_timeout(value));
    call_end();
    return r;
}

int zqma_write_depth(unsigned int value)
{
    int r = 0;
    EACH(r = wk_write_depth(value));
    call_end();
    return r;
}

void zqma_write_round_start(unsigned int value)
{
    EACH(wk_write_round_start(value));
    call_end();
}

void zqma_write_freq(int channel, unsigned int value)
{
    EACH(wk_write_freq(channel, value));
    call_end();
}

void zqma_write_phase(int channel, unsigned int value)
{
    EACH(wk_write_phase(channel, value));
    call_end();
}

int zqma_write_kernel_len(int f, unsigned int value)
{
    int r = 0;
    EACH(r = wk_write_kernel_len(f, value));
    call_end();
    return r;
}

int zqma_write_out_shift(int channel, unsigned int value)
{
    int r = 0;
    EACH(r = wk_write_out_shift(channel, value));
    call_end();
    return r;
}

void zqma_write_tap(int f, int tap, int tone, unsigned int wdata)
{
    EACH(wk_write_tap(f, tap, tone, wdata));
    call_end();
}

void zqma_write_param(int channel, int state, int word, unsigned int value)
{
    EACH(wk_write_param(channel, state, word, value));
    call_end();
}

int zqma_param_words(int bank, int channel, unsigned int words[12])
{
    FIRST();
    return wk_param_words(bank, channel, words);
}

unsigned int zqma_read_reg(int addr, int *known)
{
    FIRST();
    return wk_read_reg(addr, known);
}

void zqma_out_of_step_clear(int mask, unsigned long long a, unsigned long long b)
{
    EACH(wk_out_of_step_clear(mask, a, b));
    call_end();
}

int zqma_out_of_step_read(unsigned long long r, unsigned int value)
{
    EACH(wk_out_of_step_read(r, value));
    return call_end();
}

void zqma_out_of_step_bounds(unsigned long long r, int *maybe, int *sure)
{
    EACH({
        int may_each, sure_each;
        wk_out_of_step_bounds(r, each_ ? &may_each : maybe, each_ ? &sure_each : sure);
    });
    call_end();
}

void zqma_restart(void)
{
    EACH(wk_restart());
    call_end();
}

void zqma_enable(int on)
{
    EACH(wk_enable(on));
    call_end();
}

void zqma_clear_counters(void)
{
    EACH(wk_clear_counters());
    call_end();
}

void zqma_swap_write(unsigned long long cycle)
{
    EACH(wk_swap_write(cycle));
    call_end();
}

int zqma_swap_response(unsigned long long response_cycle)
{
    EACH(wk_swap_response(response_cycle));
    return call_end();
}

int zqma_swap_resolve(unsigned int r_swap, unsigned long long response_cycle)
{
    EACH(wk_swap_resolve(r_swap, response_cycle));
    return call_end();
}

void zqma_swap_refused(void)
{
    EACH(wk_swap_refused());
    call_end();
}

int zqma_swap_pending(void)
{
    FIRST();
    return wk_swap_pending();
}

int zqma_swap_x(unsigned long long *x)
{
    FIRST();
    return wk_swap_x(x);
}

int zqma_active_bank(void)
{
    FIRST();
    return wk_active_bank();
}

int zqma_swap_seen(unsigned long long cycle, int pending)
{
    EACH(wk_swap_seen(cycle, pending));
    return call_end();
}

static void step_call(const void *arg)
{
    wk_step(*(const unsigned long long *)arg);
}

void zqma_step(unsigned long long cycle)
{
    call_choosing(step_call, &cycle, cycle);
}

typedef struct {
    int f;
    unsigned long long cycle;
    int lane, mask, round, final_round, prepared;
} trigger_call_t;

static void trigger_call(const void *arg)
{
    const trigger_call_t *a = (const trigger_call_t *)arg;
    m.ret = wk_trigger(a->f, a->cycle, a->lane, a->mask, a->round, a->final_round, a->prepared);
}

int zqma_trigger(int f, unsigned long long cycle, int lane, int mask, int round, int final_round,
                 int prepared)
{
    trigger_call_t a = {f, cycle, lane, mask, round, final_round, prepared};
    call_choosing(trigger_call, &a, cycle);
    return m.ret;
}

void zqma_sample_word(int f, unsigned long long cycle, int x[4])
{
    FIRST();
    wk_sample_word(f, cycle, x);
}

int zqma_room(int f)
{
    FIRST();
    return wk_room(f);
}

int zqma_merge_leaving(void)
{
    FIRST();
    return m.merge_leaving;
}

typedef struct {
    int f, ready, low_is_error;
} room_seen_t;

static int room_agrees(const void *arg)
{
    const room_seen_t *a = (const room_seen_t *)arg;
    int room = wk_room(a->f);
    return !(a->ready && !room) && !(!a->ready && room && a->low_is_error);
}

static void room_report(const void *arg)
{
    const room_seen_t *a = (const room_seen_t *)arg;
    error("trig_ready_o[%d] %d against the room of this outcome", a->f, a->ready);
}

int zqma_room_seen(int f, int ready, int low_is_error)
{
    room_seen_t a = {f, ready, low_is_error};
    keep_agreeing(room_agrees, room_report, &a);
    return wk_room(f);
}

int zqma_feedback(int f, unsigned long long cycle, int valid, int channel, int qubit, int round,
                  unsigned int shot, unsigned long long timestamp, int status, int llr, int hard,
                  int leak, int erasure, int bank)
{
    EACH(wk_feedback(f, cycle, valid, channel, qubit, round, shot, timestamp, status, llr, hard,
                     leak, erasure, bank));
    return call_end();
}

int zqma_expected(int f, unsigned long long cycle, int *channel, int *round, unsigned int *shot,
                  unsigned long long *timestamp, int *status, int *llr, int *leak, int *bank)
{
    FIRST();
    return wk_expected(f, cycle, channel, round, shot, timestamp, status, llr, leak, bank);
}

int zqma_last_record(int *channel, int *i, int *q, int *prepared, int *bank)
{
    FIRST();
    return wk_last_record(channel, i, q, prepared, bank);
}

int zqma_last_timing(int *overrun, unsigned long long *accepted, unsigned long long *last_cycle,
                     int *position)
{
    FIRST();
    return wk_last_timing(overrun, accepted, last_cycle, position);
}

int zqma_last_generation(int *bank_open)
{
    FIRST();
    return wk_last_generation(bank_open);
}

int zqma_beat(unsigned long long cycle, unsigned long long tdata, int tlast)
{
    EACH(wk_beat(cycle, tdata, tlast));
    return call_end();
}

int zqma_outstanding(void)
{
    FIRST();
    return wk_outstanding();
}

int zqma_frames_left(void)
{
    FIRST();
    return wk_frames_left();
}

long long zqma_counter(int index, long long *hi)
{
    FIRST();
    return wk_counter(index, hi);
}

typedef struct {
    int index;
    long long value;
} counter_seen_t;

static int counter_agrees(const void *arg)
{
    const counter_seen_t *a = (const counter_seen_t *)arg;
    long long hi, lo = wk_counter(a->index, &hi);
    return a->value >= (lo & 0xffffffffLL) && a->value <= (hi & 0xffffffffLL);
}

static void counter_report(const void *arg)
{
    const counter_seen_t *a = (const counter_seen_t *)arg;
    error("counter %d is %lld against this outcome", a->index, a->value);
}

/* The caller reports a read that every outcome rules out. */
int zqma_counter_seen(int index, long long value)
{
    counter_seen_t a = {index, value};
    return !keep_agreeing(counter_agrees, counter_report, &a);
}

int zqma_check_run(void)
{
    EACH(wk_check_run());
    return call_end();
}

int zqma_finish(void)
{
    EACH(wk_finish());
    call_end();
    return g.errors;
}

void zqma_summary(void)
{
    FIRST();
    wk_summary();
}
