#include <stdio.h>
#include <string.h>

#include "zq_model.h"
#include "zq_model_adc.h"

static int passed;
static int failed;

#define CHECK_EQ(got, want)                                                                  \
    do {                                                                                     \
        if ((long long)(got) == (long long)(want)) {                                         \
            passed++;                                                                        \
        } else {                                                                             \
            failed++;                                                                        \
            printf("FAIL %s:%d: %s = %lld, expected %lld\n", __FILE__, __LINE__, #got,       \
                   (long long)(got), (long long)(want));                                     \
        }                                                                                    \
    } while (0)

typedef struct {
    int f;
    unsigned long long cycle;
    int channel, round, status, llr, leak, bank;
    unsigned int shot;
    unsigned long long timestamp;
    int bank_open; /* the rules left the bank open */
} seen_t;

static seen_t seen[64];
static int seen_n;
static unsigned long long now;
static unsigned long long beats[1];
static int swap_late_lines; /* feedlines whose LATE records are answered as swap-late */
static int normal_channel = -1; /* a LATE record of this channel is answered as NORMAL */

/* One cycle: step, the given trigger, the words, and every awaited record
 * answered as the model expects it. */
static void cycle(int f, int lane, int mask, int round, int final_round)
{
    int x[4];
    zqma_step(now);
    if (f >= 0)
        zqma_trigger(f, now, lane, mask, round, final_round, 0);
    for (int k = 0; k < ZQMA_FEEDLINES; k++)
        zqma_sample_word(k, now, x);
    for (int k = 0; k < ZQMA_FEEDLINES; k++) {
        seen_t s;
        memset(&s, 0, sizeof(s));
        if (zqma_expected(k, now, &s.channel, &s.round, &s.shot, &s.timestamp, &s.status, &s.llr,
                          &s.leak, &s.bank)) {
            s.f = k;
            s.cycle = now;
            if (s.channel == normal_channel && s.status == ZQM_ST_LATE)
                s.status = ZQM_ST_NORMAL;
            zqma_feedback(k, now, 1, s.channel, s.channel, s.round, s.shot, s.timestamp,
                          s.status, s.llr, s.llr < 0, s.leak,
                          s.status >= 4 ||
                              (s.status == ZQM_ST_LATE && ((swap_late_lines >> k) & 1)),
                          s.bank);
            zqma_last_generation(&s.bank_open);
            if (seen_n < 64)
                seen[seen_n++] = s;
        } else {
            zqma_feedback(k, now, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        }
    }
    now++;
}

static void idle(int cycles)
{
    for (int c = 0; c < cycles; c++)
        cycle(-1, 0, 0, 0, 0);
}

/* far lead entries of feedline 1 whose rounds step by 2, 70 cycles apart;
 * returns the grant cycle of the last */
static unsigned long long strays(int count, int *round)
{
    unsigned long long grant = 0;
    for (int k = 0; k < count; k++) {
        grant = now + 2;
        cycle(1, 0, 0x01, *round, 0);
        *round += 2;
        idle(69);
    }
    return grant;
}

/* Both banks: mixtures and flat taps, with the swap between them that completes
 * at once because no round has opened. Returns the bank active after it. */
static int load_banks(void)
{
    unsigned int words[12];
    int active = -1;
    for (int b = 0; b < 2; b++) {
        for (int c = 0; c < ZQMA_CHANNELS; c++) {
            zqm_gen_channel(3 + (unsigned long long)b, c, 2, 4.0, words);
            for (int s = 0; s < 3; s++)
                for (int w = 0; w < 4; w++)
                    zqma_write_param(c, s, w, words[4 * s + w]);
        }
        for (int f = 0; f < ZQMA_FEEDLINES; f++)
            for (int t = 0; t < ZQMA_TONES; t++) {
                zqma_write_out_shift(8 * f + t, 19);
                zqma_write_tap(f, 0, t, 8738);
            }
        if (b == 0) {
            cycle(-1, 0, 0, 0, 0);
            zqma_swap_write(0);
            for (int c = 1; c < 6; c++)
                cycle(-1, 0, 0, 0, 0);
            CHECK_EQ(zqma_swap_resolve(0, 3), 0);
            cycle(-1, 0, 0, 0, 0);
            CHECK_EQ(zqma_swap_seen(6, 0), 0);
            active = zqma_active_bank();
        }
    }
    return active;
}

/* frame entry of a record, or of a timeout erasure, after a previous entry */
static int frame_entry(const seen_t *s, int *prev_value, int *prev_erased)
{
    int meas = s ? zqm_measurement_entry(s->llr, s->leak, s->leak) : zqm_measurement_entry(0, 1, 0);
    int value = (int)(signed char)(meas & 0xff), erased = (meas >> 8) & 1;
    int entry = zqm_detector_entry(value, erased, (meas >> 9) & 1, *prev_value, *prev_erased);
    *prev_value = erased ? 0 : value;
    *prev_erased = erased;
    return entry;
}

/* Round 0 completes at once. Round 1 is opened by feedline 0's grant in cycle
 * 102, so with a TIMEOUT of 200 its timer expires in one of cycles 302 to 326.
 * Feedline 1's entry of the round is granted in cycle 310 and may find it open
 * or closed. The record is answered as found open or closed, then the frame
 * of round 1 as either. */
static void timer_interval(int found_open, int frame_open)
{
    zqma_reset();
    now = 0;
    seen_n = 0;
    zqma_gen_noise(11, 0.5, 20.0);
    CHECK_EQ(zqma_write_map(0, 0x80000000u), 0);
    CHECK_EQ(zqma_write_map(8, 0x80000108u), 0);
    load_banks();
    CHECK_EQ(zqma_write_timeout(200), 0);
    zqma_restart();
    zqma_enable(1);
    int errors = zqma_errors();

    while (now < 10)
        cycle(-1, 0, 0, 0, 0);
    cycle(0, 0, 0x01, 0, 0);
    cycle(1, 0, 0x01, 0, 0);
    while (now < 100)
        cycle(-1, 0, 0, 0, 0);
    cycle(0, 0, 0x01, 1, 0);
    while (now < 308)
        cycle(-1, 0, 0, 0, 0);
    normal_channel = found_open ? 8 : -1;
    cycle(1, 0, 0x01, 1, 0);
    idle(400);
    normal_channel = -1;
    CHECK_EQ(zqma_errors(), errors);
    CHECK_EQ(seen_n, 4);
    const seen_t *check[2][2] = {{NULL, NULL}, {NULL, NULL}};
    for (int k = 0; k < seen_n; k++)
        if (seen[k].round >= 0 && seen[k].round < 2)
            check[seen[k].round][seen[k].channel == 8] = &seen[k];
    if (!check[0][0] || !check[0][1] || !check[1][0] || !check[1][1]) {
        CHECK_EQ(0, 1);
        return;
    }
    CHECK_EQ(check[1][1]->status, found_open ? ZQM_ST_NORMAL : ZQM_ST_LATE);

    int prev_value[2] = {0, 0}, prev_erased[2] = {1, 1};
    for (int r = 0; r < 2; r++) {
        unsigned long long beat = zqm_frame_header(0, 2, r);
        for (int e = 0; e < 2; e++) {
            const seen_t *from = r == 1 && e == 1 && !frame_open ? NULL : check[r][e];
            beat |= (unsigned long long)frame_entry(from, &prev_value[e], &prev_erased[e])
                    << (32 + 16 * e);
        }
        int frame_errors = zqma_beat(now, beat, 1);
        CHECK_EQ(frame_errors, r == 1 && frame_open != found_open ? 1 : 0);
    }
    long long hi;
    CHECK_EQ(zqma_counter(ZQM_CNT_TIMEOUT, &hi), found_open ? 0 : 1);
    CHECK_EQ(zqma_counter(ZQM_CNT_LATE, &hi), found_open ? 0 : 1);
    CHECK_EQ(zqma_counter(ZQM_CNT_FRAMES, &hi), 2);
}

int main(void)
{
    zqma_set_verbose(1);
    zqma_reset();
    zqma_gen_noise(7, 0.5, 20.0);

    /* channels 0 (feedline 0) and 8 (feedline 1) are checks 0 and 1, qubit = channel */
    CHECK_EQ(zqma_write_map(0, 0x80000000u), 0);
    CHECK_EQ(zqma_write_map(8, 0x80000108u), 0);
    CHECK_EQ(zqma_write_map(9, 0x80000109u), 1);
    CHECK_EQ(zqma_enable_allowed(), 1);

    CHECK_EQ(load_banks(), 1);
    zqma_restart();
    zqma_enable(1);

    /* a window on feedline 0 at cycle 10, lane 1: S = 41, L = (41 + 239) / 4 = 70 */
    for (int c = (int)now; c < 10; c++)
        cycle(-1, 0, 0, 0, 0);
    cycle(0, 1, 0x01, 0, 0);
    /* an OVERRUN trigger on feedline 0 at cycle 20 (S = 80 < E = 281), granted at 22 */
    for (int c = 11; c < 20; c++)
        cycle(-1, 0, 0, 0, 0);
    cycle(0, 0, 0x01, 0, 0);
    /* the window of feedline 1 that completes round 0 */
    cycle(1, 3, 0x01, 0, 0);
    for (int c = 22; c < 200; c++)
        cycle(-1, 0, 0, 0, 0);

    CHECK_EQ(seen_n, 3);
    /* OVERRUN record: leaves the tagger at 25, enters the lane at 27, feedback at 47 */
    CHECK_EQ(seen[0].f, 0);
    CHECK_EQ(seen[0].cycle, 47);
    CHECK_EQ(seen[0].status, ZQM_ST_OVERRUN);
    CHECK_EQ(seen[0].shot, 1);
    CHECK_EQ(seen[0].timestamp, 80);
    /* window record at L + 35 */
    CHECK_EQ(seen[1].f, 0);
    CHECK_EQ(seen[1].cycle, 105);
    CHECK_EQ(seen[1].status, ZQM_ST_NORMAL);
    CHECK_EQ(seen[1].shot, 0);
    CHECK_EQ(seen[1].timestamp, 41);
    CHECK_EQ(seen[1].bank, 1);
    /* feedline 1: S = 87, L = 81, feedback at 116 */
    CHECK_EQ(seen[2].f, 1);
    CHECK_EQ(seen[2].cycle, 116);
    CHECK_EQ(seen[2].shot, 2);

    /* the round closes at the grant of cycle 23 and leaves as one detector frame; after
     * the restart every stored prev is erased, so both detectors are erasures */
    CHECK_EQ(zqma_frames_left(), 1);
    beats[0] = (unsigned long long)zqm_frame_header(0, 2, 0);
    beats[0] |= (unsigned long long)zqm_detector_entry(0, 1, 0, 0, 1) << 32;
    beats[0] |= (unsigned long long)zqm_detector_entry(0, 1, 0, 0, 1) << 48;
    long long hi;
    CHECK_EQ(zqma_beat(now, beats[0], 1), 0);
    CHECK_EQ(zqma_frames_left(), 0);
    CHECK_EQ(zqma_counter(ZQM_CNT_OVERRUN, &hi), 1);
    CHECK_EQ(zqma_counter(ZQM_CNT_FRAMES, &hi), 1);
    CHECK_EQ(zqma_outstanding(), 0);

    /* OUT_OF_STEP: far triggers of feedline 1 whose rounds step by 2 never pair */
    int maybe, sure;
    unsigned long long sixteenth = 0;
    for (int k = 0; k < 16; k++) {
        if (k == 15)
            sixteenth = now;
        cycle(1, 0, 0x01, 100 + 2 * k, 0);
        for (int c = 0; c < 70; c++)
            cycle(-1, 0, 0, 0, 0);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(maybe, k == 15 ? 2 : 0);
    }
    unsigned long long first_maybe = 0, first_sure = 0;
    for (unsigned long long r = sixteenth; r < now; r++) {
        zqma_out_of_step_bounds(r, &maybe, &sure);
        if (maybe && !first_maybe)
            first_maybe = r;
        if (sure && !first_sure)
            first_sure = r;
    }
    CHECK_EQ(first_sure - first_maybe, 6);
    CHECK_EQ(first_maybe > sixteenth, 1);
    CHECK_EQ(zqma_out_of_step_read(first_maybe - 1, 0x2), 1);
    CHECK_EQ(zqma_out_of_step_read(first_sure, 0x0), 1);
    CHECK_EQ(zqma_out_of_step_read(first_maybe, 0x0), 0);
    CHECK_EQ(zqma_out_of_step_read(first_maybe + 1, 0x2), 0);
    /* once shown, the bit stays until a clear */
    CHECK_EQ(zqma_out_of_step_read(first_maybe + 2, 0x0), 1);
    CHECK_EQ(zqma_out_of_step_read(now, 0x3), 1);

    /* a W1C write clears the bit and the count; 15 more stray leads leave it clear */
    zqma_out_of_step_clear(0x2, now, now + 6);
    for (int c = 0; c < 10; c++)
        cycle(-1, 0, 0, 0, 0);
    zqma_out_of_step_bounds(now, &maybe, &sure);
    CHECK_EQ(maybe, 0);
    for (int k = 0; k < 16; k++) {
        cycle(1, 0, 0x01, 200 + 2 * k, 0);
        for (int c = 0; c < 70; c++)
            cycle(-1, 0, 0, 0, 0);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(sure, k == 15 ? 2 : 0);
    }

    /* a restart keeps the bit and clears the count */
    zqma_restart();
    zqma_out_of_step_bounds(now, &maybe, &sure);
    CHECK_EQ(sure, 2);

    {
        /* a window with no tone holds its bank until its result: S = 4a, L = a + 59, result in
         * R = L + 14, so a swap waiting only for it completes in cycle a + 74 */
        unsigned long long a = now;
        int old_bank = zqma_active_bank();
        cycle(0, 0, 0x00, 0, 0);
        unsigned long long write = now;
        zqma_swap_write(write);
        while (now < write + 6)
            cycle(-1, 0, 0, 0, 0);
        CHECK_EQ(zqma_swap_response(now), 0);
        CHECK_EQ(zqma_swap_pending(), 1);
        while (now <= a + 74)
            cycle(-1, 0, 0, 0, 0);
        CHECK_EQ(zqma_swap_pending(), 1);
        cycle(-1, 0, 0, 0, 0);
        CHECK_EQ(zqma_swap_pending(), 0);
        CHECK_EQ(zqma_active_bank(), !old_bank);
    }

    {
        /* clears among stray lead entries (granted two cycles after their trigger) */
        zqma_out_of_step_clear(0x2, now, now + 3);
        idle(20);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(maybe, 0);
        int round = 300;
        unsigned long long grant = strays(15, &round);
        grant = strays(1, &round);
        /* the 16th 3 cycles before the acceptance: before the clear, after it, or set in its cycle */
        zqma_out_of_step_clear(0x2, grant + 3, grant + 6);
        idle(20);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(maybe, 2);
        CHECK_EQ(sure, 0);
        CHECK_EQ(zqma_out_of_step_read(now, 0x0), 0);
        strays(15, &round);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(maybe, 2);
        CHECK_EQ(sure, 0);
        strays(1, &round);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(sure, 2);

        /* the 16th 9 cycles before the acceptance is forgotten with the clear */
        zqma_out_of_step_clear(0x2, now, now + 3);
        idle(20);
        strays(15, &round);
        grant = strays(1, &round);
        CHECK_EQ(zqma_out_of_step_read(now, 0x2), 0);
        zqma_out_of_step_clear(0x2, grant + 9, grant + 12);
        idle(20);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(maybe, 0);
        strays(15, &round);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(maybe, 0);
        strays(1, &round);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(sure, 2);

        /* one granted 9 cycles after the acceptance counts toward the next 16 */
        zqma_out_of_step_clear(0x2, now, now + 3);
        idle(20);
        strays(15, &round);
        unsigned long long accept = now + 1;
        zqma_out_of_step_clear(0x2, accept, accept + 3);
        idle(8);
        grant = strays(1, &round);
        CHECK_EQ(grant, accept + 9);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(maybe, 0);
        strays(14, &round);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(maybe, 0);
        strays(1, &round);
        zqma_out_of_step_bounds(now, &maybe, &sure);
        CHECK_EQ(sure, 2);

        /* the window's edges: 8 cycles after the acceptance, and 8 before it */
        for (int side = 0; side < 2; side++) {
            zqma_out_of_step_clear(0x2, now, now + 3);
            idle(20);
            strays(15, &round);
            if (!side) {
                accept = now + 1;
                zqma_out_of_step_clear(0x2, accept, accept + 3);
                idle(7);
                grant = strays(1, &round);
                CHECK_EQ(grant, accept + 8);
            } else {
                grant = strays(1, &round);
                accept = grant + 8;
                zqma_out_of_step_clear(0x2, accept, accept + 3);
            }
            idle(20);
            zqma_out_of_step_bounds(now, &maybe, &sure);
            CHECK_EQ(maybe, 2);
            CHECK_EQ(sure, 0);
            strays(15, &round);
            zqma_out_of_step_bounds(now, &maybe, &sure);
            CHECK_EQ(maybe, 2);
            CHECK_EQ(sure, 0);
            strays(1, &round);
            zqma_out_of_step_bounds(now, &maybe, &sure);
            CHECK_EQ(sure, 2);
        }
    }

    {
        /* SWAP EFFECT
         * Round 0 complete and handed over, so R_swap is 1 and the round condition
         * holds from the first cycle after the request's effect, five cycles after
         * the write's acceptance A. A LATE window of feedline 0 accepted in A + 2
         * keeps the old bank busy past the response in A + 20. */
        int errors_before = zqma_errors();
        cycle(0, 0, 0x01, 0, 0);
        cycle(1, 0, 0x01, 0, 0);
        for (int c = 0; c < 200; c++)
            cycle(-1, 0, 0, 0, 0);
        int old_bank = zqma_active_bank();
        unsigned long long a = now;
        seen_n = 0;
        zqma_swap_write(a);
        cycle(-1, 0, 0, 0, 0);
        cycle(-1, 0, 0, 0, 0);
        cycle(0, 0, 0x01, 0, 0); /* A + 2: before the effect, the old bank */
        while (now < a + 6)
            cycle(-1, 0, 0, 0, 0);
        swap_late_lines = 1 << 1;
        cycle(1, 0, 0x01, 0, 0); /* A + 6: below R_swap, swap-late */
        cycle(-1, 0, 0, 0, 0);
        cycle(1, 0, 0x01, 1, 0); /* A + 8: R_swap, the new bank, a window after all */
        while (now < a + 20)
            cycle(-1, 0, 0, 0, 0);
        CHECK_EQ(zqma_swap_response(a + 20), 0);
        CHECK_EQ(zqma_swap_resolve(1, a + 20), 0);
        CHECK_EQ(zqma_swap_pending(), 1);
        for (int c = 0; c < 300; c++)
            cycle(-1, 0, 0, 0, 0);
        swap_late_lines = 0;
        CHECK_EQ(seen_n, 3);
        CHECK_EQ(seen[0].f, 1);
        CHECK_EQ(seen[0].status, ZQM_ST_LATE);
        CHECK_EQ(seen[0].llr, 0);
        CHECK_EQ(seen[0].bank, old_bank);
        CHECK_EQ(seen[1].f, 0);
        CHECK_EQ(seen[1].status, ZQM_ST_LATE);
        CHECK_EQ(seen[1].bank, old_bank);
        CHECK_EQ(seen[2].f, 1);
        CHECK_EQ(seen[2].status, ZQM_ST_NORMAL);
        CHECK_EQ(seen[2].bank, !old_bank);
        CHECK_EQ(zqma_errors(), errors_before);

        /* Round 1 completed, so R_swap is 2 and nothing of the old bank is in
         * flight: the swap completes in A + 6, the first cycle after the effect,
         * and a trigger below R_swap accepted there is swap-late. */
        CHECK_EQ(zqma_swap_seen(now, 0), 0);
        cycle(0, 0, 0x01, 1, 0);
        for (int c = 0; c < 200; c++)
            cycle(-1, 0, 0, 0, 0);
        old_bank = zqma_active_bank();
        a = now;
        seen_n = 0;
        zqma_swap_write(a);
        while (now < a + 6)
            cycle(-1, 0, 0, 0, 0);
        swap_late_lines = 1 << 1;
        cycle(1, 0, 0x01, 1, 0);
        while (now < a + 20)
            cycle(-1, 0, 0, 0, 0);
        CHECK_EQ(zqma_swap_response(a + 20), 0);
        CHECK_EQ(zqma_swap_resolve(2, a + 20), 0);
        CHECK_EQ(zqma_swap_pending(), 0);
        CHECK_EQ(zqma_active_bank(), !old_bank);
        for (int c = 0; c < 100; c++)
            cycle(-1, 0, 0, 0, 0);
        swap_late_lines = 0;
        CHECK_EQ(seen_n, 1);
        CHECK_EQ(seen[0].status, ZQM_ST_LATE);
        CHECK_EQ(seen[0].llr, 0);
        CHECK_EQ(seen[0].bank, old_bank);
        CHECK_EQ(zqma_errors(), errors_before);

        /* A far pair of feedline 0 resynchronises to round 600 at the second
         * grant g, and a request takes effect in g + 2, before the highest round
         * becomes 600 in g + 4: R_swap is 2. A trigger of round 2 accepted in
         * g + 3 takes the new bank and is LATE once the base has moved. */
        CHECK_EQ(zqma_swap_seen(now, 0), 0);
        old_bank = zqma_active_bank();
        long long resync_hi;
        long long resyncs = zqma_counter(ZQM_CNT_RESYNC, &resync_hi);
        cycle(0, 0, 0x01, 600, 0);
        for (int c = 0; c < 70; c++)
            cycle(-1, 0, 0, 0, 0);
        cycle(0, 0, 0x01, 600, 0);
        while (zqma_counter(ZQM_CNT_RESYNC, &resync_hi) == resyncs && now < a + 20000)
            cycle(-1, 0, 0, 0, 0);
        unsigned long long grant = now - 1;
        seen_n = 0;
        a = grant - 3;
        zqma_swap_write(a);
        while (now < grant + 3)
            cycle(-1, 0, 0, 0, 0);
        cycle(1, 0, 0x01, 2, 0);
        while (now < a + 20)
            cycle(-1, 0, 0, 0, 0);
        CHECK_EQ(zqma_swap_response(a + 20), 0);
        CHECK_EQ(zqma_swap_resolve(2, a + 20), 0);
        for (int c = 0; c < 400; c++)
            cycle(-1, 0, 0, 0, 0);
        int found_late = 0;
        for (int k = 0; k < seen_n; k++)
            if (seen[k].f == 1 && seen[k].round == 2) {
                found_late++;
                CHECK_EQ(seen[k].status, ZQM_ST_LATE);
                CHECK_EQ(seen[k].bank, !old_bank);
                CHECK_EQ(seen[k].bank_open, 0);
            }
        CHECK_EQ(found_late, 1);
        CHECK_EQ(zqma_errors(), errors_before);

        /* a trigger in the effect cycle is an error: every trigger ready is low there */
        CHECK_EQ(zqma_swap_seen(now, 0), 0);
        a = now;
        zqma_swap_write(a);
        while (now < a + 5)
            cycle(-1, 0, 0, 0, 0);
        cycle(2, 0, 0x01, 1, 0);
        CHECK_EQ(zqma_errors(), errors_before + 1);
    }

    /* the timer's interval: either outcome, then a frame that contradicts the first */
    timer_interval(1, 1);
    timer_interval(0, 0);
    timer_interval(1, 0);
    timer_interval(0, 1);

    printf("model adc: %d passed, %d failed\n", passed, failed);
    return failed != 0;
}
