#include <stdio.h>

#include "zq_model_stats.h"

static int passed;
static int failed;

#define CHECK_EQ(got, want)                                                                  \
    do {                                                                                     \
        long long got_ = (long long)(got), want_ = (long long)(want);                        \
        if (got_ == want_) {                                                                 \
            passed++;                                                                        \
        } else {                                                                             \
            failed++;                                                                        \
            printf("FAIL %s:%d: %s = %lld, expected %lld\n", __FILE__, __LINE__, #got, got_, \
                   want_);                                                                   \
        }                                                                                    \
    } while (0)

#define OKAY   0
#define SLVERR 2

static long long field(int channel, int state, int f)
{
    unsigned long long lo = zqs_moment_word(channel, state, 2 * f);
    long long hi = (int)zqs_moment_word(channel, state, 2 * f + 1);
    return (long long)((unsigned long long)hi << 32 | lo);
}

static void record(unsigned long long cycle, int channel, int i, int q, int label)
{
    zqs_record(cycle, channel, i, q, label, 0, 7, 5, 0, 0, 0, 1, cycle + 3);
}

/* A write of the statistics registers: returns the model's errors. */
static int write(unsigned long long b_cycle, int addr, unsigned int data, int resp, int *counted)
{
    return zqs_write(b_cycle, addr, data, 0xf, resp, counted);
}

/* Reset, then past both reset clears */
static unsigned long long start(void)
{
    zqs_reset();
    zqs_tick(10000);
    return 10000;
}

static void test_take_effect(void)
{
    int counted;
    unsigned long long b;
    int errors = zqs_errors();
    b = start() + 100;

    /* a freeze applies from the cycle after the first b_valid cycle */
    record(b - 1, 3, 10, 20, 0);
    CHECK_EQ(write(b, ZQS_REG_STATS_CTRL, 1, OKAY, &counted), 0);
    record(b, 3, 10, 20, 0);
    record(b + 1, 3, 10, 20, 0);
    record(b + 2, 3, 10, 20, 3);
    zqs_tick(b + 10);
    CHECK_EQ(field(3, 0, 0), 2);
    CHECK_EQ(zqs_counter_lo(1), 1);

    /* a written clear skips exactly the records of its 768 cycles */
    CHECK_EQ(write(b + 20, ZQS_REG_STATS_CTRL, 2, OKAY, &counted), 0);
    record(b + 20, 3, 1, 1, 1);
    record(b + 21, 3, 1, 1, 1);
    record(b + 20 + 768, 3, 1, 1, 1);
    record(b + 20 + 769, 3, -7, 9, 2);
    zqs_tick(b + 1000);
    CHECK_EQ(field(3, 0, 0), 0);
    CHECK_EQ(field(3, 1, 0), 0);
    CHECK_EQ(field(3, 2, 0), 1);
    CHECK_EQ(field(3, 2, 1), -7);
    CHECK_EQ(field(3, 2, 2), 9);
    CHECK_EQ(field(3, 2, 3), 49);
    CHECK_EQ(field(3, 2, 4), 81);
    CHECK_EQ(field(3, 2, 5), -63);
    CHECK_EQ(zqs_moment_word(3, 2, 3), 0xffffffffu);
    CHECK_EQ(zqs_moment_word(3, 2, 9), 0u);
    CHECK_EQ(zqs_counter_lo(1), 4);
    CHECK_EQ(zqs_counter_hi(1), 4);
    CHECK_EQ(zqs_errors(), errors);
}

static void test_refusals(void)
{
    int counted;
    unsigned long long b;
    int errors;
    b = start();
    errors = zqs_errors();

    /* not frozen: settings and snapshot loads refused and counted */
    CHECK_EQ(write(b + 10, ZQS_REG_HIST_SELECT, 5, SLVERR, &counted), 0);
    CHECK_EQ(counted, 1);
    CHECK_EQ(write(b + 20, ZQS_REG_MOMENT_SELECT, 5, SLVERR, &counted), 0);
    CHECK_EQ(counted, 1);
    CHECK_EQ(write(b + 30, ZQS_REG_MOMENT_SELECT, 0x300, SLVERR, &counted), 0);
    CHECK_EQ(counted, 0);
    CHECK_EQ(zqs_write(b + 40, ZQS_REG_STATS_CTRL, 1, 0x3, SLVERR, &counted), 0);
    CHECK_EQ(counted, 0);
    CHECK_EQ(zqs_read(b + 50, b + 52, ZQS_REG_HIST_BASE + 8, 0, SLVERR, &counted), 0);
    CHECK_EQ(counted, 1);
    CHECK_EQ(zqs_read(b + 60, b + 62, ZQS_REG_MOMENT_BASE, 0, OKAY, &counted), 0);

    /* a clear request while that clear runs */
    CHECK_EQ(write(b + 100, ZQS_REG_STATS_CTRL, 4, OKAY, &counted), 0);
    CHECK_EQ(write(b + 200, ZQS_REG_STATS_CTRL, 4, SLVERR, &counted), 0);
    CHECK_EQ(counted, 1);
    CHECK_EQ(write(b + 210, ZQS_REG_STATS_CTRL, 2, OKAY, &counted), 0);
    CHECK_EQ(write(b + 220, ZQS_REG_STATS_CTRL, 6, SLVERR, &counted), 0);
    CHECK_EQ(write(b + 230, ZQS_REG_STATS_CTRL, 4, OKAY, &counted), 1);
    CHECK_EQ(zqs_errors(), errors + 1);
    CHECK_EQ(write(b + 5000, ZQS_REG_STATS_CTRL, 4, OKAY, &counted), 0);
}

static void test_histogram(void)
{
    int counted;
    unsigned long long b = start();
    int errors = zqs_errors();
    write(b + 10, ZQS_REG_STATS_CTRL, 1, OKAY, &counted);
    zqs_tick(b + 11);
    write(b + 20, ZQS_REG_HIST_SELECT, 7 | 3 << 8, OKAY, &counted);
    write(b + 30, ZQS_REG_HIST_OFFSET, (36u & 0xffff) | ((unsigned)-100 & 0xffff) << 16, OKAY,
          &counted);
    write(b + 40, ZQS_REG_HIST_SHIFT, 2 | 4 << 8, OKAY, &counted);
    write(b + 50, ZQS_REG_STATS_CTRL, 0, OKAY, &counted);
    zqs_tick(b + 51);

    record(b + 60, 7, 100, -100, 0);     /* x 16, y 0 */
    record(b + 61, 7, 100, -100 + 64, 2); /* y 4 */
    record(b + 62, 7, -32768, 32767, 1); /* x 0, y 63 */
    record(b + 63, 7, 32767, -32768, 1); /* x 63, y 0 */
    record(b + 64, 7, 39, -37, 2);       /* x 0 (3 >> 2), y 3 (63 >> 4) */
    record(b + 65, 7, 40, -37, 3);       /* label 3: not taken */
    record(b + 66, 6, 40, -37, 0);       /* other channel */
    zqs_record(b + 67, 7, 40, -37, 0, 4, 1, 0, 0, 0, 1, 0, 0); /* UNMAPPED */
    zqs_tick(b + 80);
    CHECK_EQ(zqs_bin(16), 1);
    CHECK_EQ(zqs_bin(64 * 4 + 16), 1);
    CHECK_EQ(zqs_bin(64 * 63), 1);
    CHECK_EQ(zqs_bin(63), 1);
    CHECK_EQ(zqs_bin(64 * 3), 1);
    CHECK_EQ(zqs_hist_taken(), 5);
    CHECK_EQ(zqs_labelled(), 6);
    CHECK_EQ(zqs_errors(), errors);
}

static void test_saturation(void)
{
    unsigned long long b = start();
    for (int n = 0; n < 131071; n++)
        record(b + 1 + (unsigned)n, 9, -32768, -32768, 2);
    CHECK_EQ(field(9, 2, 5), 131071LL << 30);
    CHECK_EQ(zqs_counter_lo(0), 0);
    record(b + 131072, 9, -32768, -32768, 2);
    CHECK_EQ(field(9, 2, 5), (1LL << 47) - 1);
    CHECK_EQ(zqs_counter_lo(0), 1);
    record(b + 131073, 9, 0, 0, 2);
    CHECK_EQ(zqs_counter_lo(0), 1);
    record(b + 131074, 9, 1, -1, 2);
    CHECK_EQ(field(9, 2, 5), (1LL << 47) - 2);
    CHECK_EQ(zqs_counter_lo(0), 1);
    CHECK_EQ(zqs_moment_word(9, 2, 11), 0x7fffu);
    CHECK_EQ(field(9, 2, 3), (131072LL << 30) + 1);
}

static void test_capture(void)
{
    int counted;
    unsigned long long b = start();
    write(b + 10, ZQS_REG_CAPTURE_CTRL, 1 | 2 | 5 << 8, OKAY, &counted);
    record(b + 10, 5, 1, 2, 0);
    record(b + 11, 5, -1, -2, 3);
    record(b + 12, 4, 1, 2, 0);
    zqs_record(b + 13, 5, 0x1234, -3, 2, 4, 0xbeef, 0, 0, 0, 1, 1, 0x123456789ULL);
    zqs_tick(b + 20);
    CHECK_EQ(zqs_capture_count(), 2);
    CHECK_EQ(zqs_capture_running(), 1);
    CHECK_EQ(zqs_capture_word(0, 0), 0xfffeffffu);
    CHECK_EQ(zqs_capture_word(0, 1), 0x03000705u);
    CHECK_EQ(zqs_capture_word(0, 2), 0x105u);
    CHECK_EQ(zqs_capture_word(0, 3), (unsigned)(b + 14));
    CHECK_EQ(zqs_capture_word(1, 0), 0xfffd1234u);
    CHECK_EQ(zqs_capture_word(1, 1), 0x92beef05u);
    CHECK_EQ(zqs_capture_word(1, 2), 0x100u);
    CHECK_EQ(zqs_capture_word(1, 3), 0x23456789u);
    for (int n = 0; n < 1100; n++)
        record(b + 100 + (unsigned)n, 5, n, n, 1);
    CHECK_EQ(zqs_capture_count(), 1024);
    CHECK_EQ(zqs_capture_running(), 0);
    CHECK_EQ(zqs_capture_word(1023, 0), 1021u | 1021u << 16);
}

/* Snapshot words of channel 1, state 0, for I = first .. last and Q = 0 */
static void entry_words(unsigned int words[ZQS_MOMENT_WORDS], int first, int last)
{
    long long count = last - first + 1, sum = 0, squares = 0;
    for (int i = first; i <= last; i++) {
        sum += i;
        squares += (long long)i * i;
    }
    for (int k = 0; k < ZQS_MOMENT_WORDS; k++)
        words[k] = 0;
    words[3 * 12 + 0] = (unsigned)count;
    words[3 * 12 + 2] = (unsigned)sum;
    words[3 * 12 + 6] = (unsigned)squares;
}

/* The reset clear ends somewhere in its allowance: the records near its end
 * are settled from the COUNT total, and must be a suffix. */
static void test_reset_clear(void)
{
    static unsigned int words[ZQS_MOMENT_WORDS];
    int errors;

    zqs_reset();
    for (int t = 700; t < 800; t++)
        record((unsigned)t, 1, t, 0, 0);
    CHECK_EQ(zqs_ambiguous(), 21);
    CHECK_EQ(zqs_counter_lo(1), 64);
    CHECK_EQ(zqs_counter_hi(1), 85);
    errors = zqs_errors();
    entry_words(words, 770, 799);
    CHECK_EQ(zqs_check_moments(words), 0);
    CHECK_EQ(zqs_ambiguous(), 0);
    CHECK_EQ(zqs_counter_lo(1), 70);
    CHECK_EQ(zqs_counter_hi(1), 70);
    CHECK_EQ(field(1, 0, 1), (770 + 799) * 30 / 2);
    CHECK_EQ(zqs_errors(), errors);

    zqs_reset();
    for (int t = 700; t < 800; t++)
        record((unsigned)t, 1, t, 0, 0);
    entry_words(words, 764, 793);
    CHECK_EQ(zqs_check_moments(words) > 0, 1);

    /* a STATUS read showing the clear done takes the later records */
    zqs_reset();
    for (int t = 700; t < 780; t++)
        record((unsigned)t, 1, t, 0, 0);
    CHECK_EQ(zqs_read(776, 778, ZQS_REG_STATS_STATUS, 2, OKAY, &errors), 0);
    CHECK_EQ(zqs_ambiguous(), 15);
    for (int t = 780; t < 800; t++)
        record((unsigned)t, 1, t, 0, 0);
    CHECK_EQ(zqs_ambiguous(), 15);
}

int main(void)
{
    test_take_effect();
    test_refusals();
    test_histogram();
    test_saturation();
    test_capture();
    test_reset_clear();
    printf("statistics model self-test: %d passed, %d failed\n", passed, failed);
    return failed != 0;
}
