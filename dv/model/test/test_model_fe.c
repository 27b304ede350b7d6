#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "zq_model.h"
#include "zq_model_fe.h"

static int passed;
static int failed;

#define CHECK(cond, ...)                                \
    do {                                                \
        if (cond) {                                     \
            passed++;                                   \
        } else {                                        \
            failed++;                                   \
            printf("FAIL %s:%d: ", __FILE__, __LINE__); \
            printf(__VA_ARGS__);                        \
            printf("\n");                               \
        }                                               \
    } while (0)

#define CHECK_EQ(got, want)                                                            \
    CHECK((long long)(got) == (long long)(want), "%s = %lld, expected %lld", #got,     \
          (long long)(got), (long long)(want))

#define PI 3.14159265358979323846

static uint64_t rng_state = 0x243F6A8885A308D3ULL;

static uint32_t rnd32(void)
{
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return (uint32_t)((rng_state * 0x2545F4914F6CDD1DULL) >> 32);
}

static int rnd_range(int lo, int hi)
{
    return lo + (int)(rnd32() % (uint32_t)(hi - lo + 1));
}

/* NCO */
static void test_table(void)
{
    CHECK_EQ(zqm_fe_qw(0), 101);
    CHECK_EQ(zqm_fe_qw(255), 32767);
    CHECK_EQ(zqm_fe_qw(128), 23241);
    int rising = 1;
    for (int j = 1; j < 256; j++)
        rising &= zqm_fe_qw(j) > zqm_fe_qw(j - 1);
    CHECK(rising, "quarter-wave table not rising");
}

static void test_lo_points(void)
{
    /* j = 0 and u = -2048 give d = -3217: sq = 101 - 101, cq = 32767 */
    static const struct {
        unsigned int p;
        int s, c;
    } points[] = {
        {0x00000000u, 0, 32767},
        {0x40000000u, 32767, 0},
        {0x80000000u, 0, -32767},
        {0xC0000000u, -32767, 0},
    };
    for (size_t n = 0; n < sizeof(points) / sizeof(points[0]); n++) {
        int s, c;
        zqm_fe_lo(points[n].p, &s, &c);
        CHECK(s == points[n].s && c == points[n].c, "lo(%08x) = (%d, %d), expected (%d, %d)",
              points[n].p, s, c, points[n].s, points[n].c);
    }

    /* at the table point itself (u = 0) the table value comes out unchanged */
    int s, c;
    zqm_fe_lo((37u << 22) | (2048u << 10), &s, &c);
    CHECK(s == zqm_fe_qw(37) && c == zqm_fe_qw(255 - 37), "lo at table point 37: (%d, %d)", s,
          c);
}

static void test_lo_error(void)
{
    double worst = 0.0;
    int in_range = 1;
    for (uint64_t n = 0; n < (1u << 20); n++) {
        uint32_t p = (uint32_t)(n << 12) | (rnd32() & 0xfffu);
        int s, c;
        zqm_fe_lo(p, &s, &c);
        double theta = 2.0 * PI * p / 4294967296.0;
        double es = fabs(s - 32767.0 * sin(theta));
        double ec = fabs(c - 32767.0 * cos(theta));
        worst = fmax(worst, fmax(es, ec));
        in_range &= s >= -32767 && s <= 32767 && c >= -32767 && c <= 32767;
    }
    printf("nco: worst error %.3f LSB against 32767 sin and cos\n", worst);
    CHECK(worst < 1.5, "LO error %.3f LSB", worst);
    CHECK(in_range, "LO out of +-32767");
}

static void test_mixer(void)
{
    int exact = 1, in_range = 1;
    for (int n = 0; n < 200000; n++) {
        uint32_t p = rnd32();
        int s, c, mi, mq;
        zqm_fe_lo(p, &s, &c);
        zqm_fe_mix(-8192, p, &mi, &mq);
        exact &= mi == -c && mq == s;
        int x = rnd_range(-8192, 8191);
        zqm_fe_mix(x, p, &mi, &mq);
        in_range &= mi >= -32768 && mi <= 32767 && mq >= -32768 && mq <= 32767;
    }
    CHECK(exact, "mixer with x = -8192 is not (-cos, sin)");
    CHECK(in_range, "mixer output out of s16");

    int mi, mq;
    zqm_fe_mix(100, 0, &mi, &mq);
    CHECK(mi == 400 && mq == 0, "mix(100, 0) = (%d, %d)", mi, mq);
    zqm_fe_mix(-100, 0, &mi, &mq);
    CHECK(mi == -400 && mq == 0, "mix(-100, 0) = (%d, %d)", mi, mq);
    zqm_fe_mix(8191, 0x40000000u, &mi, &mq);
    CHECK(mi == 0 && mq == -32763, "mix(8191, quarter) = (%d, %d)", mi, mq);
}

static void test_output(void)
{
    CHECK_EQ(zqm_fe_output(3, 1), 2);
    CHECK_EQ(zqm_fe_output(-3, 1), -1);
    CHECK_EQ(zqm_fe_output(-4, 1), -2);
    CHECK_EQ(zqm_fe_output(5, 0), 5);
    CHECK_EQ(zqm_fe_output(32768, 0), 32767);
    CHECK_EQ(zqm_fe_output(-32769, 0), -32768);
    CHECK_EQ(zqm_fe_output(65535, 1), 32767);
    CHECK_EQ(zqm_fe_output(65533, 1), 32767);
    CHECK_EQ(zqm_fe_output(65532, 1), 32766);
    CHECK_EQ(zqm_fe_output(-65536, 1), -32768);
    CHECK_EQ(zqm_fe_output(-65537, 1), -32768);
    long long big = (1LL << 47) - 1;
    CHECK_EQ(zqm_fe_output(big, 47), 1);
    CHECK_EQ(zqm_fe_output(-big - 1, 47), -1);
    CHECK_EQ(zqm_fe_output((1LL << 46) - 1, 47), 0);
}

/* WINDOWS */
static int x_buf[ZQM_FE_W_MAX];
static int taps_i[ZQM_FE_TAPS];
static int taps_q[ZQM_FE_TAPS];

static void test_window_hand(void)
{
    /* constant 100 at phase 0: every mixed sample is (400, 0) */
    for (int n = 0; n < 240; n++)
        x_buf[n] = 100;
    memset(taps_i, 0, sizeof(taps_i));
    memset(taps_q, 0, sizeof(taps_q));
    taps_i[0] = 1;
    int i, q;
    long long re, im;
    zqm_fe_window_tone(x_buf, 4, 60, 0, 0, taps_i, taps_q, 1, 2, &i, &q, &re, &im);
    CHECK(re == 96000 && im == 0 && i == 24000 && q == 0, "constant window: %lld %lld %d %d", re,
          im, i, q);

    /* the last tap holds for boxcars past K - 1, and the complex product */
    taps_i[0] = 0;
    taps_i[1] = 2;
    taps_q[1] = -3;
    zqm_fe_window_tone(x_buf, 4, 60, 0, 0, taps_i, taps_q, 2, 0, &i, &q, &re, &im);
    CHECK(re == 59 * 1600 * 2 && im == 59 * 1600 * -3, "K = 2 window: %lld %lld", re, im);
    CHECK(i == 32767 && q == -32768, "K = 2 window saturation: %d %d", i, q);
    CHECK(zqm_fe_window_tone(x_buf, 4, 59, 0, 0, taps_i, taps_q, 2, 0, &i, &q, 0, 0) == -1,
          "W = 236 accepted");
}

static void test_window_double(void)
{
    double worst = 0.0;
    int misses = 0;
    for (int trial = 0; trial < 400; trial++) {
        int decim = rnd_range(4, 64);
        int lo = (240 + decim - 1) / decim, hi = 4800 / decim;
        if (hi > 1200)
            hi = 1200;
        int boxcars = rnd_range(lo, trial < 40 ? hi : (lo + 8 < hi ? lo + 8 : hi));
        int len = rnd_range(1, 256);
        unsigned int freq = rnd32(), phase = rnd32();
        int amplitude = 1 << rnd_range(0, 13);
        for (int n = 0; n < decim * boxcars; n++)
            x_buf[n] = rnd_range(-amplitude, amplitude - 1);
        int tap_bits = rnd_range(0, 15);
        double weight = 0.0;
        for (int k = 0; k < ZQM_FE_TAPS; k++) {
            taps_i[k] = rnd_range(-(1 << tap_bits), (1 << tap_bits) - 1);
            taps_q[k] = rnd_range(-(1 << tap_bits), (1 << tap_bits) - 1);
        }
        for (int k = 0; k < boxcars; k++) {
            int t = k < len - 1 ? k : len - 1;
            weight += abs(taps_i[t]) + abs(taps_q[t]);
        }

        long long re, im;
        double dre, dim;
        int i, q;
        zqm_fe_window_tone(x_buf, decim, boxcars, freq, phase, taps_i, taps_q, len, 0, &i, &q,
                           &re, &im);
        zqm_fe_window_tone_double(x_buf, decim, boxcars, freq, phase, taps_i, taps_q, len, &dre,
                                  &dim);
        /* each mixed sample is off by the LO error (under 1.5 LSB) and 0.5 of rounding */
        double bound = weight * decim * 2.0 + 1e-6 * (fabs(dre) + fabs(dim)) + 1.0;
        double err = fmax(fabs(re - dre), fabs(im - dim));
        if (err > bound)
            misses++;
        if (bound > 0)
            worst = fmax(worst, err / bound);

        /* with a shift that keeps the point in range, I and Q near the real values */
        double mag = fmax(fabs(dre), fabs(dim));
        int shift = 0;
        while (shift < 47 && mag / ldexp(1.0, shift) > 30000.0)
            shift++;
        zqm_fe_window_tone(x_buf, decim, boxcars, freq, phase, taps_i, taps_q, len, shift, &i, &q,
                           0, 0);
        double tol = bound / ldexp(1.0, shift) + 1.0;
        if (fabs(i - dre / ldexp(1.0, shift)) > tol || fabs(q - dim / ldexp(1.0, shift)) > tol)
            misses++;
    }
    printf("window: worst error %.3f of the bound against the double chain\n", worst);
    CHECK(misses == 0, "%d windows off the double chain", misses);
}

/* FEEDLINE MODEL */
static void test_feedline(void)
{
    unsigned long long ts;
    zqm_fe_reset();
    CHECK_EQ(zqm_fe_set_static(4, 60, 5), 0);
    CHECK_EQ(zqm_fe_set_static(4, 59, 5), -1);
    CHECK_EQ(zqm_fe_set_static(65, 60, 5), -1);
    CHECK_EQ(zqm_fe_set_static(4, 60, 32), -1);
    unsigned int freq[8], phase[8];
    for (int t = 0; t < 8; t++) {
        freq[t] = rnd32();
        phase[t] = rnd32();
        zqm_fe_set_tone(t, freq[t], phase[t]);
        zqm_fe_set_shift(0, t, 20 + t);
        zqm_fe_set_shift(1, t, 10 + t);
        for (int k = 0; k < 256; k++) {
            zqm_fe_tap_write(0, k, t, rnd32());
            zqm_fe_tap_write(1, k, t, rnd32());
        }
    }
    zqm_fe_set_kernel_len(0, 60);
    zqm_fe_set_kernel_len(1, 7);
    zqm_fe_tap_write(1, 3, 5, 0x8001fffeu);
    CHECK_EQ(zqm_fe_tap_read(1, 3, 5), 0x8001fffeu);

    /* S = 4c + lane + ALIGN, overrun while S < E, zero gap legal */
    CHECK_EQ(zqm_fe_trigger(10, 2, 0, &ts), 0);
    CHECK_EQ(ts, 47);
    CHECK_EQ(zqm_fe_window_end(), 287);
    CHECK_EQ(zqm_fe_trigger(69, 3, 1, &ts), 1);
    CHECK_EQ(ts, 284);
    CHECK_EQ(zqm_fe_trigger(70, 1, 1, &ts), 1);
    CHECK_EQ(zqm_fe_window_end(), 287);
    CHECK_EQ(zqm_fe_trigger(70, 2, 1, &ts), 0);
    CHECK_EQ(ts, 287);
    CHECK_EQ(zqm_fe_pending(), 2);

    static int samples[1000];
    int ended = 0, bad = 0;
    for (int c = 0; c < 200; c++) {
        for (int l = 0; l < 4; l++)
            samples[4 * c + l] = rnd_range(-8192, 8191);
        int r = zqm_fe_word((unsigned long long)c, samples[4 * c] & 0x3fff,
                            samples[4 * c + 1] & 0x3fff, samples[4 * c + 2] & 0x3fff,
                            samples[4 * c + 3]);
        if (r < 0)
            bad++;
        if (r > 0 && c != 71 && c != 131)
            bad++;
        ended += r > 0 ? r : 0;
    }
    CHECK_EQ(bad, 0);
    CHECK_EQ(ended, 2);
    CHECK_EQ(zqm_fe_word(201, 0, 0, 0, 0), -1);

    /* the streamed results equal the window function on the same samples */
    static const struct {
        unsigned long long start, last;
        int bank, len;
    } want[2] = {{47, 71, 0, 60}, {287, 131, 1, 7}};
    for (int n = 0; n < 2; n++) {
        int bank, i[8], q[8];
        unsigned long long last;
        CHECK_EQ(zqm_fe_result(&bank, i, q, &last, &ts), 0);
        CHECK(bank == want[n].bank && last == want[n].last && ts == want[n].start,
              "result %d: bank %d last %llu start %llu", n, bank, last, ts);
        int same = 1;
        for (int t = 0; t < 8; t++) {
            int ti[256], tq[256], ei, eq;
            for (int k = 0; k < 256; k++) {
                unsigned int w = zqm_fe_tap_read(want[n].bank, k, t);
                ti[k] = (int16_t)(w & 0xffffu);
                tq[k] = (int16_t)(w >> 16);
            }
            int shift = (want[n].bank ? 10 : 20) + t;
            zqm_fe_window_tone(&samples[want[n].start], 4, 60, freq[t], phase[t], ti, tq,
                               want[n].len, shift, &ei, &eq, 0, 0);
            same &= ei == i[t] && eq == q[t];
        }
        CHECK(same, "result %d differs from the window function", n);
    }
    int bank, i[8], q[8];
    CHECK_EQ(zqm_fe_result(&bank, i, q, &ts, &ts), -1);

    zqm_fe_reset();
    CHECK_EQ(zqm_fe_window_end(), 0);
    CHECK_EQ(zqm_fe_pending(), 0);
    CHECK_EQ(zqm_fe_word(0, 0, 0, 0, 0), 0);
}

/* RAW SAMPLES */
static void test_generator(void)
{
    static const unsigned int freq[8] = {0x04000000u, 0x0C000000u, 0x14000000u, 0x1C000000u,
                                         0x24000000u, 0x2C000000u, 0x34000000u, 0x3C000000u};
    const int decim = 10, boxcars = 240, samples = decim * boxcars;
    CHECK_EQ(zqm_fe_gen_setup(5, 2, 1.0, freq, 0.35, 20.0), 0);
    memset(taps_i, 0, sizeof(taps_i));
    memset(taps_q, 0, sizeof(taps_q));
    taps_i[0] = 1;

    double sum_i[8][2] = {{0}}, sum_q[8][2] = {{0}}, sum_sq[8][2] = {{0}};
    int count[8][2] = {{0}};
    long clipped = 0, total = 0;
    unsigned long long cycle = 100;
    for (int shot = 0; shot < 300; shot++) {
        int states[8];
        unsigned long long start = 4 * cycle + 1;
        CHECK_EQ(zqm_fe_gen_shot(start, samples, states), 0);
        static int raw[4 * 700];
        for (int c = 0; c < 602; c++) {
            int x[4];
            zqm_fe_gen_word(cycle + (unsigned long long)c, x);
            for (int l = 0; l < 4; l++) {
                raw[4 * c + l] = x[l];
                clipped += x[l] == 8191 || x[l] == -8192;
                total++;
            }
        }
        for (int t = 0; t < 8; t++) {
            int i, q;
            unsigned int phase = (unsigned int)(freq[t] * start);
            zqm_fe_window_tone(&raw[1], decim, boxcars, freq[t], phase, taps_i, taps_q, 1, 8,
                               &i, &q, 0, 0);
            sum_i[t][states[t]] += i;
            sum_q[t][states[t]] += q;
            sum_sq[t][states[t]] += (double)i * i + (double)q * q;
            count[t][states[t]]++;
        }
        cycle += 700;
    }
    CHECK(clipped * 100 < total, "%ld of %ld samples clipped", clipped, total);

    /* the states of every tone must stand apart after mixing down */
    int apart = 1;
    for (int t = 0; t < 8; t++) {
        double mi[2], mq[2], var = 0.0;
        for (int s = 0; s < 2; s++) {
            int n = count[t][s] ? count[t][s] : 1;
            mi[s] = sum_i[t][s] / n;
            mq[s] = sum_q[t][s] / n;
            var += sum_sq[t][s] / n - mi[s] * mi[s] - mq[s] * mq[s];
        }
        double sigma = sqrt(var / 4.0);
        double distance = hypot(mi[1] - mi[0], mq[1] - mq[0]);
        if (!(count[t][0] > 50 && count[t][1] > 50 && distance > 2.0 * sigma)) {
            apart = 0;
            printf("tone %d: %d and %d shots, distance %.1f, sigma %.1f\n", t, count[t][0],
                   count[t][1], distance, sigma);
        }
    }
    CHECK(apart, "generator states do not separate");
}

/* NCO SERIES FOR THE SPUR CHECK */
static int dump_series(const char *path)
{
    static const unsigned int worst[] = {1431655765u, 1431655766u, 2863311531u, 715827883u,
                                         715827882u,  536870912u,  1073741824u, 2147483648u,
                                         4194304u,    4194305u,    3579139413u, 268435456u};
    FILE *f = fopen(path, "w");
    if (!f)
        return -1;
    const int count = 4096;
    int series = (int)(sizeof(worst) / sizeof(worst[0])) + 64;
    for (int n = 0; n < series; n++) {
        unsigned int freq = n < (int)(sizeof(worst) / sizeof(worst[0])) ? worst[n] : rnd32();
        unsigned int phase = rnd32();
        fprintf(f, "series %u %u %d\n", freq, phase, count);
        for (int m = 0; m < count; m++) {
            int s, c;
            zqm_fe_lo(phase + (unsigned int)m * freq, &s, &c);
            fprintf(f, "%d %d\n", c, s);
        }
    }
    return fclose(f);
}

/* usage: test_model_fe [NCO_DUMP] */
int main(int argc, char **argv)
{
    test_table();
    test_lo_points();
    test_lo_error();
    test_mixer();
    test_output();
    test_window_hand();
    test_window_double();
    test_feedline();
    test_generator();
    if (argc > 1)
        CHECK(dump_series(argv[1]) == 0, "cannot write %s", argv[1]);
    printf("model fe: %d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
