#include <math.h>
#include <stdint.h>

#include "zq_model.h"
#include "zq_model_int.h"

/* TABLES */
static int maxstar_c[ZQM_MAXSTAR_SIZE];
static int boxplus_t[ZQM_BOXPLUS_SIZE];
static int tables_ready;

static void make_tables(void)
{
    if (tables_ready)
        return;
    for (int i = 0; i < ZQM_MAXSTAR_SIZE; i++)
        maxstar_c[i] = (int)floor(1024.0 * log1p(exp(-(i + 0.5) / 64.0)) + 0.5);
    for (int x = 0; x < ZQM_BOXPLUS_SIZE; x++)
        boxplus_t[x] = (int)floor(8.0 * log1p(exp(-x / 8.0)) + 0.5);
    tables_ready = 1;
}

int zqm_maxstar_table(int index)
{
    make_tables();
    if (index < 0 || index >= ZQM_MAXSTAR_SIZE)
        return 0;
    return maxstar_c[index];
}

int zqm_boxplus_table(int x)
{
    make_tables();
    if (x < 0 || x >= ZQM_BOXPLUS_SIZE)
        return 0;
    return boxplus_t[x];
}

/* FIELD ACCESS */
int64_t zqm_sext(uint64_t value, int bits)
{
    uint64_t mask = (bits >= 64) ? ~0ULL : ((1ULL << bits) - 1);
    value &= mask;
    if (bits < 64 && (value >> (bits - 1)) & 1)
        value |= ~mask;
    return (int64_t)value;
}

void zqm_unpack(const unsigned int words[12], zqm_params_t *p)
{
    for (int s = 0; s < ZQM_STATES; s++) {
        const unsigned int *w = &words[4 * s];
        p->state[s].mu_i = (int)zqm_sext(w[0], 16);
        p->state[s].mu_q = (int)zqm_sext(w[0] >> 16, 16);
        p->state[s].m11 = (int)zqm_sext(w[1], 16);
        p->state[s].m21 = (int)zqm_sext(w[1] >> 16, 16);
        p->state[s].m22 = (int)zqm_sext(w[2], 16);
        p->state[s].shift = (w[2] >> 16) & 0x1f;
        p->state[s].k = (int)zqm_sext(w[3], 20);
    }
    unsigned int field_a = (words[2] >> 21) & 0x7ff;
    unsigned int field_b0 = (words[3] >> 20) & 0xfff;
    unsigned int field_b2 = (words[11] >> 20) & 0xfff;
    p->three_states = field_a & 1;
    p->leak_enable = (field_a >> 1) & 1;
    p->bit_value = (field_a >> 2) & 7;
    p->llr_scale = field_b0 & 0x3ff;
    p->leak_threshold = (int)zqm_sext(field_b2, 12);
}

static int64_t sat(int64_t v, int64_t lo, int64_t hi)
{
    return v < lo ? lo : (v > hi ? hi : v);
}

/* LIKELIHOOD */
static int64_t state_loglik(const zqm_state_t *st, int i, int q, int64_t *y1o, int64_t *y2o,
                            int64_t *qho)
{
    int64_t d1 = (int64_t)(int16_t)i - st->mu_i;
    int64_t d2 = (int64_t)(int16_t)q - st->mu_q;
    int64_t y1_raw = (int64_t)st->m11 * d1 + (int64_t)st->m21 * d2;
    int64_t y2_raw = (int64_t)st->m22 * d2;
    int64_t rnd = st->shift > 0 ? (1LL << (st->shift - 1)) : 0;
    const int64_t y_max = (1LL << 27) - 1;
    int64_t y1 = sat((y1_raw + rnd) >> st->shift, -y_max - 1, y_max);
    int64_t y2 = sat((y2_raw + rnd) >> st->shift, -y_max - 1, y_max);
    uint64_t sq = (uint64_t)(y1 * y1) + (uint64_t)(y2 * y2);
    int64_t q_half = (int64_t)((sq + (1ULL << 22)) >> 23);
    int64_t l = (int64_t)st->k - q_half;
    if (l < -(1LL << 31))
        l = -(1LL << 31);
    if (y1o)
        *y1o = y1;
    if (y2o)
        *y2o = y2;
    if (qho)
        *qho = q_half;
    return l;
}

long long zqm_likelihood(const unsigned int words[12], int state, int i, int q,
                         long long *y1, long long *y2, long long *q_half)
{
    zqm_params_t p;
    int64_t a, b, c;
    zqm_unpack(words, &p);
    if (state < 0 || state >= ZQM_STATES)
        state = 0;
    int64_t l = state_loglik(&p.state[state], i, q, &a, &b, &c);
    if (y1)
        *y1 = a;
    if (y2)
        *y2 = b;
    if (q_half)
        *q_half = c;
    return l;
}

long long zqm_maxstar(long long a, long long b)
{
    make_tables();
    int64_t diff = a > b ? a - b : b - a;
    int64_t index = diff >> 4;
    int64_t corr = index < ZQM_MAXSTAR_SIZE ? maxstar_c[index] : 0;
    return (a > b ? a : b) + corr;
}

/* LLR AND LEAKAGE */
int zqm_classify_detail(const unsigned int words[12], int i, int q, long long *l0,
                        long long *l1, long long *l2, long long *m0, long long *m1,
                        long long *d, int *hard, int *leak)
{
    zqm_params_t p;
    zqm_unpack(words, &p);
    int used = p.three_states ? 3 : 2;
    int64_t l[3] = {0, 0, 0};
    for (int s = 0; s < used; s++)
        l[s] = state_loglik(&p.state[s], i, q, 0, 0, 0);

    int64_t group[2] = {0, 0};
    int members[2] = {0, 0};
    for (int s = 0; s < used; s++) {
        int b = (p.bit_value >> s) & 1;
        group[b] = members[b] ? zqm_maxstar(group[b], l[s]) : l[s];
        members[b]++;
    }

    int64_t diff;
    if (!members[1])
        diff = ZQM_D_MAX;
    else if (!members[0])
        diff = -ZQM_D_MAX;
    else
        diff = sat(group[0] - group[1], -ZQM_D_MAX, ZQM_D_MAX);

    int64_t v = diff * (int64_t)p.llr_scale;
    int64_t llr = sat((v + (1LL << 14)) >> 15, -ZQM_LLR_MAX, ZQM_LLR_MAX);

    int leaked = 0;
    if (p.three_states && p.leak_enable)
        leaked = (l[2] - zqm_maxstar(l[0], l[1])) > (int64_t)p.leak_threshold * 64;

    if (l0)
        *l0 = l[0];
    if (l1)
        *l1 = l[1];
    if (l2)
        *l2 = l[2];
    if (m0)
        *m0 = members[0] ? group[0] : 0;
    if (m1)
        *m1 = members[1] ? group[1] : 0;
    if (d)
        *d = diff;
    if (hard)
        *hard = llr < 0;
    if (leak)
        *leak = leaked;
    return (int)llr;
}

int zqm_classify(const unsigned int words[12], int i, int q, int *leak)
{
    return zqm_classify_detail(words, i, q, 0, 0, 0, 0, 0, 0, 0, leak);
}

/* BOXPLUS AND ENTRIES */
int zqm_boxplus(int a, int b)
{
    make_tables();
    a = (int)(int8_t)a;
    b = (int)(int8_t)b;
    int abs_a = a < 0 ? -a : a;
    int abs_b = b < 0 ? -b : b;
    int m = abs_a < abs_b ? abs_a : abs_b;
    int s = (a < 0) ^ (b < 0);
    int sum = a + b < 0 ? -(a + b) : a + b;
    int dif = a - b < 0 ? -(a - b) : a - b;
    int v = (s ? -m : m) + zqm_boxplus_table(sum) - zqm_boxplus_table(dif);
    return (int)sat(v, -ZQM_LLR_MAX, ZQM_LLR_MAX);
}

int zqm_measurement_entry(int value, int erased, int leak)
{
    int v = erased ? 0 : (value & 0xff);
    return v | ((erased ? 1 : 0) << 8) | ((leak ? 1 : 0) << 9);
}

int zqm_detector_entry(int cur_value, int cur_erased, int cur_leak, int prev_value,
                       int prev_erased)
{
    int erased = cur_erased || prev_erased;
    int v = erased ? 0 : zqm_boxplus(cur_value, prev_value);
    return (v & 0xff) | ((erased ? 1 : 0) << 8) | ((cur_leak ? 1 : 0) << 9);
}

unsigned int zqm_frame_header(int kind, int count, int round)
{
    return ((unsigned int)kind & 3u) | (((unsigned int)count & 0x1ffu) << 2) |
           (((unsigned int)round & 0xffffu) << 16);
}

unsigned long long zqm_gap_beat(int first, int last, long long rounds)
{
    long long count = rounds < 0 ? 0 : rounds > 0xffff ? 0xffff : rounds;
    return zqm_frame_header(2, 0, first) | ((unsigned long long)(last & 0xffff) << 32) |
           ((unsigned long long)count << 48);
}

/* DOUBLE-PRECISION LLR */
double zqm_state_real(const zqm_state_t *st, double i, double q)
{
    double scale = ldexp(1.0, -(16 + st->shift));
    double l11 = st->m11 * scale, l21 = st->m21 * scale, l22 = st->m22 * scale;
    double d1 = i - st->mu_i, d2 = q - st->mu_q;
    double y1 = l11 * d1 + l21 * d2;
    double y2 = l22 * d2;
    return st->k / 1024.0 - 0.5 * (y1 * y1 + y2 * y2);
}

static double lse_add(double acc, double x, int first)
{
    if (first)
        return x;
    double hi = acc > x ? acc : x;
    double lo = acc > x ? x : acc;
    return hi + log1p(exp(lo - hi));
}

double zqm_llr_nats(const unsigned int words[12], int i, int q)
{
    zqm_params_t p;
    zqm_unpack(words, &p);
    int used = p.three_states ? 3 : 2;
    double group[2] = {0, 0};
    int members[2] = {0, 0};
    for (int s = 0; s < used; s++) {
        int b = (p.bit_value >> s) & 1;
        double l = zqm_state_real(&p.state[s], (int16_t)i, (int16_t)q);
        group[b] = lse_add(group[b], l, !members[b]);
        members[b]++;
    }
    if (!members[1])
        return 1e300;
    if (!members[0])
        return -1e300;
    return (group[0] - group[1]) * (p.llr_scale / 256.0);
}

double zqm_llr_double(const unsigned int words[12], int i, int q)
{
    double nats = zqm_llr_nats(words, i, q);
    if (fabs(nats) >= 1e299)
        return nats;
    return 8.0 * nats;
}
