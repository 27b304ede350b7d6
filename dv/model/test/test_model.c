#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "zq_model.h"

static int passed;
static int failed;

#define CHECK(cond, ...)                       \
    do {                                       \
        if (cond) {                            \
            passed++;                          \
        } else {                               \
            failed++;                          \
            printf("FAIL %s:%d: ", __FILE__, __LINE__); \
            printf(__VA_ARGS__);               \
            printf("\n");                      \
        }                                      \
    } while (0)

#define CHECK_EQ(got, want) CHECK((long long)(got) == (long long)(want), "%s = %lld, expected %lld", #got, (long long)(got), (long long)(want))

/* PARAMETER SETS */
static unsigned int state_word0(int mu_i, int mu_q)
{
    return ((unsigned int)mu_i & 0xffff) | (((unsigned int)mu_q & 0xffff) << 16);
}

/* two states, sigma 4 (m = 16384, shift 0), means (0, 0) and (100, 0), k = 0 */
static void two_state(unsigned int w[12], int scale)
{
    memset(w, 0, 12 * sizeof(unsigned int));
    w[0] = state_word0(0, 0);
    w[1] = 16384;
    w[2] = 16384 | (0x2u << 2 << 21);        /* bit_value 0b010 */
    w[3] = (unsigned int)scale << 20;
    w[4] = state_word0(100, 0);
    w[5] = 16384;
    w[6] = 16384;
    w[7] = 0;
}

static void three_state(unsigned int w[12], int threshold)
{
    two_state(w, 256);
    w[2] = 16384 | ((0x1u | 0x2u | (0x6u << 2)) << 21);
    w[8] = state_word0(0, 100);
    w[9] = 16384;
    w[10] = 16384;
    w[11] = ((unsigned int)threshold & 0xfff) << 20;
}

/* UNIT FUNCTIONS */
static void test_tables(void)
{
    CHECK_EQ(zqm_boxplus_table(0), 6);
    CHECK_EQ(zqm_boxplus_table(1), 5);
    CHECK_EQ(zqm_boxplus_table(8), 3);
    CHECK_EQ(zqm_boxplus_table(21), 1);
    CHECK_EQ(zqm_boxplus_table(22), 0);
    CHECK_EQ(zqm_boxplus_table(36), 0);
    CHECK_EQ(zqm_boxplus_table(254), 0);

    /* C[0] = round(1024 ln(1 + e^(-1/128))) = 706 by the formula */
    CHECK_EQ(zqm_maxstar_table(0), 706);
    CHECK_EQ(zqm_maxstar_table(1), 698);
    CHECK_EQ(zqm_maxstar_table(487), 1);
    CHECK_EQ(zqm_maxstar_table(488), 0);
    CHECK_EQ(zqm_maxstar_table(511), 0);
    CHECK_EQ(zqm_maxstar_table(512), 0);
    int monotonic = 1;
    for (int i = 1; i < 512; i++)
        monotonic &= zqm_maxstar_table(i) <= zqm_maxstar_table(i - 1);
    CHECK(monotonic, "max-star table not monotonic");

    CHECK_EQ(zqm_maxstar(0, 0), 706);
    CHECK_EQ(zqm_maxstar(100, 0), 100 + 659);
    CHECK_EQ(zqm_maxstar(-16, 0), 0 + 698);
    CHECK_EQ(zqm_maxstar(0, 8192), 8192);
}

static void test_boxplus(void)
{
    CHECK_EQ(zqm_boxplus(127, 127), 121);
    CHECK_EQ(zqm_boxplus(-127, 127), -121);
    CHECK_EQ(zqm_boxplus(-127, -127), 121);
    CHECK_EQ(zqm_boxplus(10, 20), 8);       /* 10 + T[30] - T[10] = 10 + 0 - 2 */
    CHECK_EQ(zqm_boxplus(127, 50), 50);
    CHECK_EQ(zqm_boxplus(-50, 127), -50);
    CHECK_EQ(zqm_boxplus(0, 127), 0);
    CHECK_EQ(zqm_boxplus(1, 1), 0);         /* 1 + T[2] - T[0] = 1 + 5 - 6 */
    CHECK_EQ(zqm_boxplus(3, -3), -3 + 6 - 3);
    CHECK_EQ(zqm_boxplus(20, 20), 20 + 0 - 6);
    int symmetric = 1;
    for (int a = -127; a <= 127; a++)
        for (int b = -127; b <= 127; b++)
            symmetric &= zqm_boxplus(a, b) == zqm_boxplus(b, a) &&
                         zqm_boxplus(a, b) == -zqm_boxplus(-a, b) &&
                         zqm_boxplus(a, b) >= -127 && zqm_boxplus(a, b) <= 127;
    CHECK(symmetric, "boxplus not symmetric or out of range");

    CHECK_EQ(zqm_detector_entry(127, 0, 0, 50, 0), 50);
    CHECK_EQ(zqm_detector_entry(-50, 0, 1, 127, 0), 0x2ce);
    CHECK_EQ(zqm_detector_entry(40, 0, 0, 0, 1), 0x100);
    CHECK_EQ(zqm_detector_entry(0, 1, 1, 12, 0), 0x300);
    CHECK_EQ(zqm_measurement_entry(-127, 0, 0), 0x81);
    CHECK_EQ(zqm_frame_header(1, 3, 7), 0x0007000d);

    /* gap beats: the count saturates at 65535 */
    CHECK_EQ(zqm_gap_beat(65535, 2, 4), 0x00040002ffff0002ULL);
    CHECK_EQ(zqm_gap_beat(103, 40102, 40000), 0x9c409ca600670002ULL);
    CHECK_EQ(zqm_gap_beat(103, 14566, 65534) >> 48, 65534);
    CHECK_EQ(zqm_gap_beat(103, 14566, 65535) >> 48, 65535);
    CHECK_EQ(zqm_gap_beat(103, 14566, 80000), 0xffff38e600670002ULL);
    CHECK_EQ(zqm_gap_beat(103, 14566, 1LL << 40) >> 48, 65535);
}

static void test_classify(void)
{
    unsigned int w[12];
    int leak = -1;
    long long l0, l1, l2, m0, m1, d, y1, y2, qh;
    int hard;
    two_state(w, 256);

    /* (49, 0): l0 = -49^2 * 32, l1 = -51^2 * 32, D = 6400 = 6.25 nat = 50 LSB */
    int llr = zqm_classify_detail(w, 49, 0, &l0, &l1, &l2, &m0, &m1, &d, &hard, &leak);
    CHECK_EQ(l0, -76832);
    CHECK_EQ(l1, -83232);
    CHECK_EQ(d, 6400);
    CHECK_EQ(llr, 50);
    CHECK_EQ(hard, 0);
    CHECK_EQ(leak, 0);
    CHECK_EQ(zqm_classify(w, 51, 0, &leak), -50);

    /* exact tie */
    llr = zqm_classify_detail(w, 50, 0, 0, 0, 0, 0, 0, &d, &hard, &leak);
    CHECK_EQ(d, 0);
    CHECK_EQ(llr, 0);
    CHECK_EQ(hard, 0);

    /* saturation: D = 320000 gives 2500 before the clamp */
    CHECK_EQ(zqm_classify(w, 0, 0, &leak), 127);
    CHECK_EQ(zqm_classify(w, 100, 0, &leak), -127);
    two_state(w, 1023);
    CHECK_EQ(zqm_classify(w, 300, 0, &leak), -127);
    zqm_classify_detail(w, 2000, 0, 0, 0, 0, 0, 0, &d, &hard, &leak);
    CHECK_EQ(d, -4194303);                  /* -12187.5 nat clamped */
    /* beyond the s28 range both states saturate alike: a tie */
    CHECK_EQ(zqm_classify(w, 32767, 0, &leak), 0);

    /* scale 0.5: 6.25 nat becomes 25 LSB, -2 LSB rounds half up */
    two_state(w, 128);
    CHECK_EQ(zqm_classify(w, 49, 0, &leak), 25);
    CHECK_EQ(zqm_classify(w, 0, 0, &leak), 127);

    /* y with shift: rounding half up, arithmetic shift */
    two_state(w, 256);
    w[1] = 3;
    w[2] = (w[2] & ~0x1f0000u) | (2u << 16);
    zqm_likelihood(w, 0, 1, 0, &y1, &y2, &qh);
    CHECK_EQ(y1, 1);                        /* (3 + 2) >>> 2 */
    zqm_likelihood(w, 0, -1, 0, &y1, &y2, &qh);
    CHECK_EQ(y1, -1);                       /* (-3 + 2) >>> 2 */
    zqm_likelihood(w, 0, -2, 0, &y1, &y2, &qh);
    CHECK_EQ(y1, -1);                       /* (-6 + 2) >>> 2 */
    zqm_likelihood(w, 0, 2, 0, &y1, &y2, &qh);
    CHECK_EQ(y1, 2);                        /* (6 + 2) >>> 2 */

    /* y saturation to s28 and l saturation at -2^31 */
    two_state(w, 256);
    w[0] = state_word0(-32768, -32768);
    w[1] = 32767;
    w[2] = (w[2] & ~0xffffu) | 32767u;
    long long l = zqm_likelihood(w, 0, 32767, 32767, &y1, &y2, &qh);
    CHECK_EQ(y1, (1LL << 27) - 1);
    CHECK_EQ(y2, (1LL << 27) - 1);
    CHECK_EQ(qh, 4294967232LL);            /* 2 (2^27 - 1)^2 >> 23, rounded */
    CHECK_EQ(l, -2147483648LL);

    /* empty groups */
    two_state(w, 256);
    w[2] &= ~(0x7u << 23);                  /* both states bit 0 */
    CHECK_EQ(zqm_classify(w, 100, 0, &leak), 127);
    w[2] |= 0x3u << 23;                     /* both states bit 1 */
    CHECK_EQ(zqm_classify(w, 0, 0, &leak), -127);

    /* three states, leakage at (0, 100) with threshold 0 */
    three_state(w, 0);
    llr = zqm_classify_detail(w, 0, 100, &l0, &l1, &l2, &m0, &m1, &d, &hard, &leak);
    CHECK_EQ(l0, -320000);
    CHECK_EQ(l1, -640000);
    CHECK_EQ(l2, 0);
    CHECK_EQ(m1, zqm_maxstar(-640000, 0));
    CHECK_EQ(leak, 1);
    CHECK_EQ(llr, -127);
    CHECK_EQ(zqm_classify(w, 0, 0, &leak), 127);
    CHECK_EQ(leak, 0);
    /* at (0, 50): l0 = l2, so l2 - maxstar(l0, l1) = -706 - ... < 0 */
    zqm_classify(w, 0, 50, &leak);
    CHECK_EQ(leak, 0);
    three_state(w, -16);                    /* threshold -1 nat: -1024 */
    zqm_classify(w, 0, 50, &leak);
    CHECK_EQ(leak, 1);
    w[2] &= ~(0x2u << 21);                  /* leak_enable 0 */
    zqm_classify(w, 0, 100, &leak);
    CHECK_EQ(leak, 0);

    /* double model agrees with the hand values */
    two_state(w, 256);
    CHECK(zqm_llr_double(w, 49, 0) == 50.0, "double model %.6f", zqm_llr_double(w, 49, 0));
    CHECK(zqm_llr_double(w, 50, 0) == 0.0, "double model tie");
}

/* BLOCK MODEL */
typedef struct {
    int status, llr, hard, leak, erasure, qubit, mask, ambiguous;
    unsigned int shot;
    int errors;
} point_t;

static unsigned long long tdata(int i, int q, int ch, int round, int final_bit)
{
    return ((unsigned long long)(i & 0xffff)) | ((unsigned long long)(q & 0xffff) << 16) |
           ((unsigned long long)ch << 32) | ((unsigned long long)(round & 0xffff) << 40) |
           ((unsigned long long)final_bit << 56) | (3ULL << 57);
}

static point_t point(unsigned long long cycle, int i, int ch, int round, int final_bit,
                     int dut_status, int dut_bank)
{
    point_t p;
    p.errors = zqm_point(cycle, tdata(i, 0, ch, round, final_bit), dut_status, dut_bank,
                         &p.status, &p.llr, &p.hard, &p.leak, &p.erasure, &p.qubit, &p.shot,
                         &p.mask, &p.ambiguous);
    return p;
}

static void write_params(int bank, int ch, const unsigned int w[12])
{
    for (int s = 0; s < 3; s++)
        for (int k = 0; k < 4; k++)
            zqm_write_param(bank, ch, s, k, w[4 * s + k]);
}

static unsigned long long beat0(unsigned int header, int e0, int e1)
{
    return header | ((unsigned long long)(e0 & 0xffff) << 32) |
           ((unsigned long long)(e1 & 0xffff) << 48);
}

static int frame_2(int kind, int round, int e0, int e1)
{
    return zqm_beat(beat0(zqm_frame_header(kind, 2, round), e0, e1), 1);
}

static void test_block(void)
{
    unsigned int w[12];
    point_t p;
    zqm_set_verbose(0);
    zqm_reset();
    int base_errors = zqm_errors();

    /* two checks and one data qubit */
    CHECK_EQ(zqm_write_map(10, 0x80000005u), 0);
    CHECK_EQ(zqm_write_map(11, 0x80000106u), 0);
    CHECK_EQ(zqm_enable_allowed(), 1);
    CHECK_EQ(zqm_write_map(12, 0x80000108u), 1);   /* check index 1 already used */
    CHECK_EQ(zqm_write_map(20, 0x80010007u), 0);
    CHECK_EQ(zqm_map_counts(), 0x00010002u);
    two_state(w, 256);
    write_params(0, 10, w);
    write_params(0, 11, w);
    write_params(0, 20, w);
    zqm_set_static(1000, 16, 5);
    zqm_restart();

    /* round 5 completes */
    p = point(100, 49, 10, 5, 0, 0, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.status, 0);
    CHECK_EQ(p.llr, 50);
    CHECK_EQ(p.qubit, 5);
    CHECK_EQ(p.shot, 0);
    CHECK_EQ(p.mask, 1);
    CHECK_EQ(p.erasure, 0);
    p = point(101, 0, 11, 5, 0, 0, 0);
    CHECK_EQ(p.llr, 127);
    CHECK_EQ(p.shot, 1);

    /* packing: one beat, both detectors erased after the restart */
    CHECK_EQ(zqm_beat(0x0100010000050008ULL, 1), 0);

    /* round 6 with a duplicate, then a late entry for round 5 */
    p = point(200, 0, 10, 6, 0, 0, 0);
    CHECK_EQ(p.llr, 127);
    p = point(201, 51, 11, 6, 0, 0, 0);
    CHECK_EQ(p.llr, -50);
    p = point(202, 0, 10, 6, 0, 1, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.status, 1);
    CHECK_EQ(p.llr, 127);
    p = point(300, 0, 11, 5, 0, 2, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.status, 2);
    CHECK_EQ(p.ambiguous, 0);
    /* detectors 127 [+] 50 = 50 and -50 [+] 127 = -50 */
    CHECK_EQ(zqm_beat(0x00ce003200060008ULL, 1), 0);

    /* a wrong status is flagged */
    p = point(301, 0, 11, 6, 0, 0, 0);
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(p.status, 2);

    /* final round 7: two beats */
    p = point(400, 100, 20, 7, 1, 0, 0);
    CHECK_EQ(p.llr, -127);
    CHECK_EQ(p.hard, 1);
    CHECK_EQ(p.qubit, 7);
    point(401, 50, 10, 7, 1, 0, 0);
    point(402, 0, 11, 7, 1, 0, 0);
    CHECK_EQ(zqm_beat(0x00ce00000007000dULL, 0), 0);
    CHECK_EQ(zqm_beat(0x0000000000000081ULL, 1), 0);

    /* round 8 regular: the data qubit is EXTRA; prev was erased by the final frame */
    point(500, 0, 10, 8, 0, 0, 0);
    p = point(501, 0, 20, 8, 1, 5, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.status, 5);
    point(502, 0, 11, 8, 0, 0, 0);
    CHECK_EQ(frame_2(0, 8, 0x100, 0x100), 0);

    /* an unmapped channel */
    p = point(550, 0, 99, 8, 0, 4, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.erasure, 1);
    CHECK_EQ(p.llr, 0);

    /* round 9 times out with check 1 missing; detector 0 is 127 [+] 127 */
    point(600, 0, 10, 9, 0, 0, 0);
    zqm_cycle(1500);
    CHECK_EQ(frame_2(0, 9, 0x100, 0x100), 1);      /* too early for the timer */
    zqm_cycle(1700);
    CHECK_EQ(frame_2(0, 9, 0x100, 0x100), 1);      /* wrong: detector 0 is not erased */
    zqm_reset();
    CHECK(zqm_errors() - base_errors == 3, "errors so far %d", zqm_errors() - base_errors);
    base_errors = zqm_errors();
}

static void test_block_gaps(void)
{
    unsigned int w[12];
    point_t p;
    zqm_reset();
    int base_errors = zqm_errors();
    zqm_write_map(10, 0x80000005u);
    zqm_write_map(11, 0x80000106u);
    two_state(w, 256);
    write_params(0, 10, w);
    write_params(0, 11, w);
    zqm_set_static(1000, 16, 0);
    zqm_restart();

    unsigned long long t = 100;
    /* rounds 0 to 3 complete; the decoder drops 1 and 2 */
    for (int r = 0; r < 4; r++) {
        point(t++, 0, 10, r, 0, 0, 0);
        point(t++, 0, 11, r, 0, 0, 0);
    }
    CHECK_EQ(frame_2(0, 0, 0x100, 0x100), 0);
    CHECK_EQ(zqm_beat(zqm_gap_beat(1, 2, 2), 1), 0);
    CHECK_EQ(frame_2(0, 3, 0x100, 0x100), 0);

    /* round 4 with one check, then two out-of-range entries resynchronise */
    point(t++, 0, 10, 4, 0, 0, 0);
    p = point(t++, 0, 10, 40, 0, 3, 0);
    CHECK_EQ(p.errors, 0);
    p = point(t++, 0, 99, 41, 0, 4, 0);            /* unmapped in between */
    CHECK_EQ(p.errors, 0);
    p = point(t++, 0, 11, 41, 0, 3, 0);
    CHECK_EQ(p.errors, 0);
    p = point(t++, 49, 10, 42, 0, 0, 0);
    CHECK_EQ(p.errors, 0);
    p = point(t++, 51, 11, 42, 0, 0, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(zqm_beat(zqm_gap_beat(4, 41, 38), 1), 0);
    CHECK_EQ(frame_2(0, 42, 0x100, 0x100), 0);

    /* force-close: round 59 opens 43 .. 59 and closes 43 */
    t = 3000;
    point(t++, 0, 10, 43, 0, 0, 0);
    point(t++, 0, 10, 59, 0, 0, 0);
    p = point(t++, 0, 11, 43, 0, 2, 0);            /* round 43 already closed */
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.status, 2);
    point(t++, 0, 11, 59, 0, 0, 0);
    /* round 43: detector 0 is 127 [+] 50 from round 42, check 1 a timeout erasure */
    CHECK_EQ(frame_2(0, 43, 50, 0x100), 0);
    zqm_cycle(t + 2000);
    CHECK_EQ(zqm_beat(zqm_gap_beat(44, 58, 15), 1), 0);
    CHECK_EQ(frame_2(0, 59, 0x100, 0x100), 0);

    /* timer window: an entry 1010 cycles after opening may find the round open or closed */
    t = 10000;
    point(t, 0, 10, 60, 0, 0, 0);
    p = point(t + 1010, 0, 11, 60, 0, 2, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.ambiguous, 1);
    point(t + 1020, 0, 10, 61, 0, 0, 0);
    p = point(t + 2030, 0, 11, 61, 0, 0, 0);        /* open at TIMEOUT + 9 */
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.status, 0);
    p = point(t + 3000, 0, 10, 62, 0, 0, 0);
    p = point(t + 4025, 0, 11, 62, 0, 0, 0);        /* TIMEOUT + 25: must be closed */
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(p.status, 2);
    /* prev of check 0 is 127 from round 59, check 1 is erased by the timeouts */
    CHECK_EQ(frame_2(0, 60, 121, 0x100), 0);
    CHECK_EQ(frame_2(0, 61, 121, 0x100), 0);
    zqm_cycle(t + 6000);
    CHECK_EQ(frame_2(0, 62, 121, 0x100), 0);

    CHECK_EQ(zqm_finish() - base_errors, 1);

    /* counters */
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_LATE), 3);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_OUT_OF_RANGE), 2);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_UNMAPPED), 1);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_RESYNC), 1);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_SKIPPED_ROUNDS), 38);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_DROPPED_ROUNDS), 2 + 15);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_FRAMES), 8);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_GAP_FRAMES), 3);
    /* round 43: 1, rounds 44 .. 58: 30, round 60: 1, round 62: 1 */
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_TIMEOUT), 33);
    CHECK_EQ(zqm_counter_check(ZQM_CNT_LATE, 3), 0);
    CHECK_EQ(zqm_counter_check(ZQM_CNT_DISCARDED, 0), 0);
    CHECK_EQ(zqm_counter_check(ZQM_CNT_DISCARDED, 1), 1);
}

/* Handover in cycle max(c + 5, p + 1), seen by an entry accepted in cycle t as
   it is in t + 3; timers expire from TIMEOUT to TIMEOUT + 24 after opening */
static void test_block_handover(void)
{
    unsigned int w[12];
    point_t p;
    zqm_reset();
    int base_errors = zqm_errors();
    zqm_write_map(10, 0x80000005u);
    two_state(w, 256);
    write_params(0, 10, w);
    zqm_set_static(1000, 16, 0);
    zqm_restart();

    /* round 0 closes in cycle 100 and is handed over in 105 */
    point(100, 0, 10, 0, 0, 0, 0);
    p = point(101, 0, 10, 0, 0, 1, 0);             /* held, closed: DUPLICATE */
    CHECK_EQ(p.errors, 0);
    p = point(102, 0, 10, 0, 0, 1, 0);             /* handed over: must be LATE */
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(p.status, 2);

    /* rounds 1 and 2 close in cycles 200 and 201, handed over in 205 and 206 */
    point(200, 0, 10, 1, 0, 0, 0);
    point(201, 0, 10, 2, 0, 0, 0);
    p = point(202, 0, 10, 2, 0, 2, 0);             /* 206 > 202 + 3: still held */
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(p.status, 1);
    p = point(203, 0, 10, 1, 0, 2, 0);
    CHECK_EQ(p.errors, 0);

    /* round 3 opens in cycle 300: its timer may close it from cycle 1300 on, must by 1324 */
    zqm_write_map(11, 0x80000106u);
    write_params(0, 11, w);
    point(300, 0, 10, 3, 0, 0, 0);
    p = point(1299, 0, 10, 3, 0, 2, 0);            /* open before TIMEOUT */
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(p.status, 1);
    p = point(1300, 0, 11, 3, 0, 2, 0);            /* may have expired */
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.ambiguous, 1);
    CHECK_EQ(zqm_errors() - base_errors, 3);

    point(2000, 0, 10, 4, 0, 0, 0);
    p = point(3023, 0, 11, 4, 0, 0, 0);            /* open at TIMEOUT + 23 */
    CHECK_EQ(p.errors, 0);
    point(4000, 0, 10, 5, 0, 0, 0);
    p = point(5024, 0, 11, 5, 0, 0, 0);            /* expired by TIMEOUT + 24 */
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(p.status, 2);
    zqm_reset();
}

/* Rounds 100 to 102, then resynchronisations of 20000 rounds each behind a stalled decoder,
   then two rounds; returns the first round after the skipped ranges. */
static int long_gap_run(int resyncs, int *errors)
{
    unsigned int w[12];
    point_t p;
    zqm_reset();
    zqm_write_map(10, 0x80000005u);
    zqm_write_map(11, 0x80000106u);
    two_state(w, 256);
    write_params(0, 10, w);
    write_params(0, 11, w);
    zqm_set_static(1000, 16, 100);
    zqm_restart();

    unsigned long long t = 100;
    *errors = 0;
    for (int r = 100; r < 103; r++) {
        *errors += point(t++, 0, 10, r, 0, 0, 0).errors;
        *errors += point(t++, 0, 11, r, 0, 0, 0).errors;
    }
    t += 100;
    int h = 103;
    for (int k = 0; k < resyncs; k++) {
        int y = (h + 19999) & 0xffff;
        p = point(t++, 0, 10, y, 0, 3, 0);
        *errors += p.errors + (p.status != 3);
        p = point(t++, 0, 11, y, 0, 3, 0);
        *errors += p.errors + (p.status != 3);
        h = (y + 1) & 0xffff;
        t += 50;
    }
    for (int r = 0; r < 2; r++) {
        *errors += point(t++, 0, 10, (h + r) & 0xffff, 0, 0, 0).errors;
        *errors += point(t++, 0, 11, (h + r) & 0xffff, 0, 0, 0).errors;
    }
    zqm_cycle(t + 100);
    *errors += frame_2(0, 100, 0x100, 0x100);
    *errors += frame_2(0, 101, 121, 121);
    *errors += frame_2(0, 102, 121, 121);
    return h;
}

static void test_block_long_gap(void)
{
    int errors, after, base_errors;

    /* two ranges merge into 40000 rounds, which serial arithmetic cannot read */
    after = long_gap_run(2, &errors);
    base_errors = zqm_errors();
    CHECK_EQ(errors, 0);
    CHECK_EQ(after, 40103);
    CHECK_EQ(zqm_beat(zqm_gap_beat(103, 40102, 40000), 1), 0);
    CHECK_EQ(frame_2(0, 40103, 0x100, 0x100), 0);
    CHECK_EQ(frame_2(0, 40104, 121, 121), 0);
    CHECK_EQ(zqm_finish() - base_errors, 0);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_SKIPPED_ROUNDS), 40000);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_DROPPED_ROUNDS), 0);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_RESYNC), 2);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_OUT_OF_RANGE), 4);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_GAP_FRAMES), 1);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_FRAMES), 5);

    /* four ranges, 80000 rounds: the count saturates */
    after = long_gap_run(4, &errors);
    base_errors = zqm_errors();
    CHECK_EQ(errors, 0);
    CHECK_EQ(after, (103 + 80000) & 0xffff);
    CHECK_EQ(zqm_beat(zqm_gap_beat(103, after - 1, 80000), 1), 0);
    CHECK_EQ(frame_2(0, after, 0x100, 0x100), 0);
    CHECK_EQ(frame_2(0, after + 1, 121, 121), 0);
    CHECK_EQ(zqm_finish() - base_errors, 0);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_SKIPPED_ROUNDS), 80000);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_RESYNC), 4);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_GAP_FRAMES), 1);

    /* the same range counted by serial arithmetic is wrong */
    after = long_gap_run(4, &errors);
    CHECK_EQ(zqm_beat(zqm_gap_beat(103, after - 1, 14464), 1), 1);
    CHECK_EQ(frame_2(0, after, 0x100, 0x100), 0);

    /* a round dropped after the skipped ranges joins them */
    after = long_gap_run(2, &errors);
    base_errors = zqm_errors();
    CHECK_EQ(zqm_beat(zqm_gap_beat(103, 40103, 40001), 1), 0);
    CHECK_EQ(frame_2(0, 40104, 0x100, 0x100), 0);
    CHECK_EQ(zqm_finish() - base_errors, 0);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_SKIPPED_ROUNDS), 40000);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_DROPPED_ROUNDS), 1);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_GAP_FRAMES), 1);

    /* a saturated count for 40000 rounds, and a range ending inside a skipped one */
    long_gap_run(2, &errors);
    CHECK_EQ(zqm_beat(zqm_gap_beat(103, 40102, 65535), 1), 1);
    long_gap_run(2, &errors);
    CHECK_EQ(zqm_beat(zqm_gap_beat(103, 20102 + 5000, 25000), 1), 1);
    CHECK_EQ(zqm_beat(zqm_gap_beat(103, 20102, 20000), 1), 0);
}

/* QUEUE-FULL RULE
 * One check gives one-beat frames. The output takes 128 frames behind a
 * stalled decoder and round 128 waits. Resynchronisations of 41 rounds and
 * single rounds then alternate, so at 31 entries 16 rounds wait, which is not
 * more than DEPTH. The run keeps its own queue: with `full` it drops the
 * oldest waiting round at 31 entries, else only by the DEPTH rule, holding 32.
 * Then the decoder takes every beat. Returns the model's errors. */
typedef struct {
    int first, last, skip;
} qentry_t;

static qentry_t qf_queue[64];
static int qf_n, qf_gap_first, qf_gap_last;
static long long qf_gap_rounds;

static void qf_push(int full, int skip, int first, int last)
{
    qf_queue[qf_n++] = (qentry_t){first & 0xffff, last & 0xffff, skip};
    int rounds = 0;
    for (int k = 0; k < qf_n; k++)
        rounds += !qf_queue[k].skip;
    if (rounds <= 16 && !(full && qf_n >= 31))
        return;
    if (qf_gap_first < 0)
        qf_gap_first = qf_queue[0].first;
    do {
        qf_gap_last = qf_queue[0].last;
        qf_gap_rounds += ((qf_queue[0].last - qf_queue[0].first) & 0xffff) + 1;
        memmove(qf_queue, qf_queue + 1, (size_t)--qf_n * sizeof(qentry_t));
    } while (qf_n && qf_queue[0].skip);
}

static int qf_beat(unsigned long long *c, unsigned long long beat)
{
    zqm_out_cycle(*c, 1, *c);
    zqm_cycle(*c);
    int errors = zqm_beat(beat, 1);
    (*c)++;
    return errors;
}

static int queue_full_run(int full)
{
    unsigned int w[12];
    zqm_reset();
    int base_errors = zqm_errors();
    zqm_write_map(10, 0x80000005u);
    two_state(w, 256);
    write_params(0, 10, w);
    zqm_set_static(1000, 16, 0);
    zqm_restart();
    qf_n = 0;
    qf_gap_first = -1;
    qf_gap_rounds = 0;

    unsigned long long c = 1;
    int h = 0;
    for (; h < 129; h++, c++) {
        point(c, 0, 10, h, 0, 0, 0);
        zqm_out_cycle(c, 0, c);
    }
    qf_push(full, 0, 128, 128);
    for (int k = 0; k < 30; k++) {
        int y = h + 40;
        for (unsigned long long until = c + 60; c < until; c++) {
            if (until - c == 60 || until - c == 59)
                point(c, 0, 10, y, 0, 3, 0);
            zqm_out_cycle(c, 0, c);
        }
        qf_push(full, 1, h, y);
        h = y + 1;
        for (unsigned long long until = c + 60; c < until; c++) {
            if (until - c == 60)
                point(c, 0, 10, h, 0, 0, 0);
            zqm_out_cycle(c, 0, c);
        }
        qf_push(full, 0, h, h);
        h++;
    }
    for (unsigned long long until = c + 300; c < until; c++)
        zqm_out_cycle(c, 0, c);

    /* the decoder returns: the 128 frames, the merged gap frame, then the rest */
    int errors = 0;
    for (int r = 0; r < 128 && zqm_expected_frame() == 1; r++)
        errors += qf_beat(&c, zqm_expected_beat(0));
    if (qf_gap_first >= 0)
        errors += qf_beat(&c, zqm_gap_beat(qf_gap_first, qf_gap_last, qf_gap_rounds));
    for (int k = 0; k < qf_n && zqm_expected_frame() == 1; k++)
        errors += qf_beat(&c, zqm_expected_beat(0));
    for (unsigned long long until = c + 100; c < until; c++)
        zqm_out_cycle(c, 0, c);
    zqm_finish();
    (void)errors;
    return zqm_errors() - base_errors;
}

static void test_queue_full(void)
{
    long long checked, slack;

    /* dropped at 31 entries: nothing to report */
    CHECK_EQ(queue_full_run(1), 0);
    CHECK_EQ(qf_n, 29);
    CHECK_EQ(qf_gap_first, 128);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_DROPPED_ROUNDS), 16);
    zqm_queue_summary(&checked, &slack);
    CHECK_EQ(checked, 128 + 15);

    /* dropped by the DEPTH rule alone: the first round emitted had 31 entries
       queued from it long before the decoder returned */
    CHECK(queue_full_run(0) > 0, "a missed queue-full drop passed");
    CHECK_EQ(qf_n, 31);
    CHECK(strstr(zqm_last_error(), "queue full") != NULL, "last error: %s", zqm_last_error());
}

/* One check on channel 10 with bank 0 and bank 1 loaded, timeout 1000 and
   depth 16, restarted at round_start. Returns the error count after the reset. */
static int swap_bench(const unsigned int *w0, const unsigned int *w1, int round_start)
{
    zqm_reset();
    int base_errors = zqm_errors();
    zqm_write_map(10, 0x80000005u);
    write_params(0, 10, w0);
    write_params(1, 10, w1);
    zqm_set_static(1000, 16, round_start);
    zqm_restart();
    return base_errors;
}

static void test_swap(void)
{
    unsigned int w0[12], w1[12];
    point_t p;
    two_state(w0, 256);
    two_state(w1, 128);
    int base_errors = swap_bench(w0, w1, 0);

    /* rounds 0 to 3, then a request with round 4 opened in its window */
    for (int r = 0; r < 4; r++)
        point(100 + r, 49, 10, r, 0, 0, 0);
    zqm_swap_write(150);
    p = point(151, 49, 10, 4, 0, 0, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.mask, 3);
    CHECK_EQ(p.llr, 50);
    CHECK_EQ(zqm_swap_requested(5, 150, 152), 0);
    CHECK_EQ(zqm_swap_pending(), 1);
    p = point(200, 49, 10, 5, 0, 0, 1);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.mask, 2);
    CHECK_EQ(p.llr, 25);
    CHECK_EQ(zqm_active_bank(), 1);
    p = point(250, 49, 10, 6, 0, 0, 0);
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(p.mask, 2);
    p = point(260, 49, 10, 2, 0, 2, 1);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.llr, 25);

    /* bound rule: R_swap 9 was never one past the newest round up to the response */
    zqm_swap_write(300);
    p = point(310, 0, 10, 7, 0, 0, 1);
    CHECK_EQ(p.mask, 3);
    CHECK_EQ(zqm_swap_requested(9, 300, 302), 1);
    p = point(320, 0, 10, 8, 0, 0, 1);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.mask, 2);
    CHECK_EQ(zqm_errors() - base_errors, 2);

    /* a request with no round opened completes at once */
    swap_bench(w0, w1, 9);
    zqm_swap_write(50);
    CHECK_EQ(zqm_swap_requested(9, 50, 51), 0);
    CHECK_EQ(zqm_active_bank(), 1);
    CHECK_EQ(zqm_swap_pending(), 0);
    p = point(100, 49, 10, 9, 0, 0, 1);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.llr, 25);
    CHECK_EQ(zqm_expected_counter(ZQM_CNT_SWAPS), 1);

    /* UNMAPPED points of round R_swap accepted up to the response of such a
       request may take their bank before it takes effect */
    base_errors = swap_bench(w0, w1, 9);
    zqm_swap_write(50);
    CHECK_EQ(zqm_swap_requested(9, 50, 56), 0);
    p = point(52, 49, 11, 9, 0, ZQM_ST_UNMAPPED, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.mask, 3);
    p = point(56, 49, 11, 9, 0, ZQM_ST_UNMAPPED, 0);
    CHECK_EQ(p.errors, 0);
    p = point(57, 49, 11, 9, 0, ZQM_ST_UNMAPPED, 0);
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(p.mask, 2);
    CHECK_EQ(zqm_errors() - base_errors, 1);
}

static void test_swap_due(void)
{
    unsigned int w0[12], w1[12];
    point_t p;
    two_state(w0, 256);
    two_state(w1, 128);

    /* one check: rounds 0 to 3 complete, handed over by cycle 111 */
    int base_errors = swap_bench(w0, w1, 0);
    for (int r = 0; r < 4; r++)
        point(100 + r, 49, 10, r, 0, 0, 0);
    zqm_swap_write(150);
    CHECK_EQ(zqm_swap_requested(4, 150, 152), 0);

    /* the round condition held at the request: X is 153 at the latest, the
       swap shows complete from 155, so a read issued from 153 on must see it */
    int errors = 0;
    for (int t = 160; t < 200; t++)
        errors += point((unsigned long long)t, 0, 20, 2, 0, -1, -1).errors;
    CHECK_EQ(errors, 0);
    CHECK_EQ(zqm_swap_pending(), 0);
    CHECK_EQ(zqm_swap_status(152, 1, 199), 0);
    CHECK_EQ(zqm_swap_status(153, 1, 199), 1);
    CHECK_EQ(zqm_swap_status(180, 0, 199), 0);

    /* a read waits for the points up to it */
    CHECK_EQ(zqm_swap_status(205, 1, 190), 0);
    p = point(204, 0, 20, 2, 0, -1, -1);
    CHECK_EQ(p.errors, 0);
    p = point(206, 0, 20, 2, 0, -1, -1);
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(zqm_errors() - base_errors, 2);

    /* LATE records of an old round hold nothing: swap-late on the old bank (1
       since the restart) up to X + 1 (1154), then classified on the new bank */
    zqm_restart();
    for (int r = 0; r < 4; r++)
        point(1100 + r, 49, 10, r, 0, 0, 0);
    zqm_swap_write(1150);
    CHECK_EQ(zqm_swap_requested(4, 1150, 1152), 0);
    zqm_dut_erasure(1);
    p = point(1151, 49, 10, 1, 0, 2, 1);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.erasure, 1);
    CHECK_EQ(p.llr, 0);
    errors = 0;
    for (int t = 1160; t <= 1300; t += 2) {
        zqm_dut_erasure(0);
        errors += point((unsigned long long)t, 49, 10, 1, 0, 2, 0).errors;
    }
    CHECK_EQ(errors, 0);
    zqm_dut_erasure(1);
    p = point(1302, 49, 10, 1, 0, 2, 0);
    CHECK_EQ(p.errors, 1);
    base_errors++;
    CHECK_EQ(zqm_swap_status(1152, 1, 1329), 0);
    CHECK_EQ(zqm_swap_status(1153, 1, 1329), 1);

    /* an open round holds it until its timer and handover: the timer closes it by
       100 + 1000 + 23, and the handover, X, follows 5 cycles later */
    zqm_reset();
    base_errors = zqm_errors();
    zqm_write_map(10, 0x80000005u);
    zqm_write_map(11, 0x80000106u);
    write_params(0, 10, w0);
    write_params(1, 10, w1);
    zqm_set_static(1000, 16, 0);
    zqm_restart();
    point(100, 49, 10, 0, 0, 0, 0);
    zqm_swap_write(150);
    CHECK_EQ(zqm_swap_requested(1, 150, 151), 0);
    CHECK_EQ(zqm_swap_status(1127, 1, 1200), 0);
    CHECK_EQ(zqm_swap_status(1128, 1, 1200), 1);

    /* a refused request is a pending answer at its acceptance */
    zqm_swap_write(1300);
    CHECK_EQ(zqm_swap_refused(), 0);
    CHECK_EQ(zqm_swap_status(1310, 0, 1309), 1);
    CHECK_EQ(zqm_errors() - base_errors, 2);

    /* A LATE record of round 0 takes its bank in cycle 1128, where X may lie
       from 1104 to 1128. On the new bank it finds the swap complete and is
       classified. */
    zqm_reset();
    base_errors = zqm_errors();
    zqm_write_map(10, 0x80000005u);
    zqm_write_map(11, 0x80000106u);
    write_params(0, 10, w0);
    write_params(1, 10, w1);
    zqm_set_static(1000, 16, 0);
    zqm_restart();
    point(100, 49, 10, 0, 0, 0, 0);
    zqm_swap_write(150);
    CHECK_EQ(zqm_swap_requested(1, 150, 151), 0);
    zqm_dut_erasure(0);
    p = point(1125, 49, 10, 0, 0, 2, 1);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.erasure, 0);
    CHECK_EQ(p.llr, 25);
    CHECK_EQ(zqm_swap_pending(), 0);
    CHECK_EQ(zqm_errors() - base_errors, 0);
}

/* A second request answered before the model has the records of the first one's rounds */
static void test_swap_close(void)
{
    unsigned int w0[12], w1[12];
    point_t p;
    two_state(w0, 256);
    two_state(w1, 128);
    int base_errors = swap_bench(w0, w1, 0);
    point(100, 49, 10, 0, 0, 0, 0);

    /* round 1 opened in the first request's window, its record still in the lane */
    zqm_swap_write(150);
    CHECK_EQ(zqm_swap_requested(2, 150, 152), 0);
    zqm_swap_write(165);
    CHECK_EQ(zqm_swap_requested(2, 165, 167), 0);
    p = point(151, 49, 10, 1, 0, 0, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.mask, 1);
    CHECK_EQ(p.llr, 50);

    /* a DUPLICATE joins round 1, which the first request keeps on bank 0; round 1
       closed in cycle 151 is handed over in 156, below the base for entries from 153 */
    p = point(152, 49, 10, 1, 0, 1, 1);
    CHECK_EQ(p.errors, 1);
    CHECK_EQ(p.mask, 1);

    /* a LATE record before the second request may find the first complete */
    p = point(160, 49, 10, 0, 0, 2, 1);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.mask, 3);

    /* round 2 is the second request's own */
    p = point(200, 49, 10, 2, 0, 0, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.mask, 1);
    p = point(210, 49, 10, 1, 0, 2, 0);
    CHECK_EQ(p.errors, 0);
    CHECK_EQ(p.mask, 1);
    CHECK_EQ(zqm_errors() - base_errors, 1);
}

/* RANDOM TRAFFIC, MODEL ONLY */
static unsigned long long lcg;

static int rnd(int n)
{
    lcg = lcg * 6364136223846793005ULL + 1442695040888963407ULL;
    return (int)((lcg >> 33) % (unsigned long long)n);
}

static int drain_frames(int drop_percent)
{
    int errors = 0, n;
    while ((n = zqm_expected_frame()) > 0) {
        unsigned long long b0 = zqm_expected_beat(0);
        if ((b0 & 3) != 2 && rnd(100) < drop_percent) {
            int round = (int)((b0 >> 16) & 0xffff);
            errors += zqm_beat(zqm_gap_beat(round, round, 1), 1);
            continue;
        }
        for (int b = 0; b < n; b++)
            errors += zqm_beat(zqm_expected_beat(b), b == n - 1);
    }
    return errors;
}

static void test_random(unsigned long long seed)
{
    static const int checks[6] = {3, 17, 40, 41, 200, 255};
    static const int datas[2] = {8, 99};
    unsigned int w[12];
    lcg = seed;
    zqm_reset();
    int base_errors = zqm_errors();
    for (int k = 0; k < 6; k++) {
        zqm_write_map(checks[k], 0x80000000u | ((unsigned int)k << 8) | (unsigned int)k);
        zqm_gen_channel(seed + (unsigned long long)k, checks[k], 2 + k % 2, 10.0, w);
        write_params(0, checks[k], w);
        w[3] = (w[3] & 0xfffffu) | (0x3ffu << 20);
        write_params(1, checks[k], w);
    }
    for (int k = 0; k < 2; k++) {
        zqm_write_map(datas[k], 0x80010000u | ((unsigned int)k << 8) | (unsigned int)(10 + k));
        zqm_gen_channel(seed + 10 + (unsigned long long)k, datas[k], 3, 1.0, w);
        write_params(0, datas[k], w);
        write_params(1, datas[k], w);
    }
    zqm_gen_channel(seed + 20, 5, 2, 1.0, w);
    write_params(0, 5, w);
    write_params(1, 5, w);
    zqm_set_static(300, 16, 65500);
    zqm_restart();

    unsigned long long t = 1000;
    int round = 65500, errors = 0, points = 0, normal = 0, swaps = 0;
    int newest = 0, newest_valid = 0;
    int oor_round = 0, oor_valid = 0;
    for (int step = 0; step < 3000; step++) {
        int kind = rnd(100);
        int ch, r = round, final_bit = round % 5 == 0;
        if (kind < 70) {
            ch = checks[rnd(6)];
        } else if (kind < 78) {
            ch = datas[rnd(2)];
        } else if (kind < 82) {
            ch = checks[rnd(6)];
            r = round - 1 - rnd(40);
        } else if (kind < 84) {
            ch = 5;
        } else if (kind < 86) {
            ch = checks[rnd(6)];
            r = round + 1 + rnd(20);
        } else if (kind < 87) {
            /* a link outage: two far rounds, then on from there */
            int far = round + 40 + rnd(200);
            point_t p = point(t, 0, checks[0], far, 0, -1, -1);
            errors += p.errors;
            points++;
            normal += p.status == 0;
            oor_valid = p.status == 3;
            oor_round = far & 0xffff;
            t += 1;
            ch = checks[1];
            r = far + rnd(2);
            round = r + 1;
        } else if (kind < 88) {
            /* a swap taking effect at its write, answered before the next point */
            if (newest_valid && !zqm_swap_pending()) {
                zqm_swap_write(t);
                errors += zqm_swap_requested((unsigned int)(newest + 1) & 0xffff, t, t);
                swaps++;
            }
            t += 1;
            continue;
        } else {
            round++;
            t += rnd(3) ? 1 : 200 + rnd(400);
            errors += drain_frames(10);
            continue;
        }
        int i, q, state;
        zqm_gen_shot(ch == 5 ? 5 : ch, &i, &q, &state);
        point_t p = point(t, i, ch, r & 0xffff, final_bit, -1, -1);
        errors += p.errors;
        points++;
        normal += p.status == 0;
        if ((p.status == 0 || p.status == 1 || p.status == 5) &&
            (!newest_valid || (short)(unsigned short)(r - newest) > 0)) {
            newest = r & 0xffff;
            newest_valid = 1;
        }
        /* a resynchronisation makes its second entry's round the newest */
        if (p.status == 3) {
            unsigned short step = (unsigned short)(r - oor_round);
            if (oor_valid && step <= 1) {
                newest = r & 0xffff;
                newest_valid = 1;
                oor_valid = 0;
            } else {
                oor_round = r & 0xffff;
                oor_valid = 1;
            }
        } else if (p.status != 4) {
            oor_valid = 0;
        }
        t += 1 + rnd(2);
        zqm_cycle(t + 24);
        errors += drain_frames(10);
    }
    zqm_cycle(t + 100000);
    errors += drain_frames(0);
    errors += zqm_finish() - base_errors;
    CHECK(errors == 0, "random traffic seed %llu: %d errors (%s)", seed, errors,
          zqm_last_error());
    long long counted = normal;
    for (int c = ZQM_CNT_DUPLICATE; c <= ZQM_CNT_EXTRA; c++)
        counted += zqm_expected_counter(c);
    CHECK(counted == points, "statuses add up to %lld of %d points", counted, points);
    CHECK(zqm_expected_counter(ZQM_CNT_RESYNC) > 0, "no resynchronisation");
    CHECK(swaps > 0 && zqm_expected_counter(ZQM_CNT_SWAPS) == swaps, "%lld of %d swaps",
          zqm_expected_counter(ZQM_CNT_SWAPS), swaps);
    if (getenv("ZQM_SHOW")) {
        printf("seed %llu: %d points, %d normal:", seed, points, normal);
        for (int c = 0; c < ZQM_COUNTERS; c++)
            printf(" %lld", zqm_expected_counter(c));
        printf("\n");
    }
    CHECK(zqm_expected_counter(ZQM_CNT_FRAMES) > 100, "only %lld frames",
          zqm_expected_counter(ZQM_CNT_FRAMES));
}

int main(void)
{
    test_tables();
    test_boxplus();
    test_classify();
    test_block();
    test_block_gaps();
    test_block_handover();
    test_block_long_gap();
    test_queue_full();
    test_swap();
    test_swap_due();
    test_swap_close();
    for (unsigned long long seed = 1; seed <= 20; seed++)
        test_random(seed);
    printf("model self-test: %d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
