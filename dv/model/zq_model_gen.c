#include <math.h>
#include <stdio.h>
#include <string.h>

#include "zq_model.h"
#include "zq_model_int.h"

#define ZQM_PI 3.14159265358979323846

/* PRNG */
static uint64_t splitmix64(uint64_t *x)
{
    uint64_t z = (*x += 0x9E3779B97F4A7C15ULL);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

static void rng_seed(zqm_rng_t *r, uint64_t seed)
{
    uint64_t x = seed;
    r->s = splitmix64(&x);
    if (!r->s)
        r->s = 1;
}

uint64_t zqm_rng_next(zqm_rng_t *r)
{
    r->s ^= r->s >> 12;
    r->s ^= r->s << 25;
    r->s ^= r->s >> 27;
    return r->s * 0x2545F4914F6CDD1DULL;
}

double zqm_rng_uniform(zqm_rng_t *r)
{
    return (zqm_rng_next(r) >> 11) * (1.0 / 9007199254740992.0);
}

double zqm_rng_normal(zqm_rng_t *r)
{
    double u1 = zqm_rng_uniform(r);
    double u2 = zqm_rng_uniform(r);
    if (u1 < 1e-300)
        u1 = 1e-300;
    return sqrt(-2.0 * log(u1)) * cos(2.0 * ZQM_PI * u2);
}

/* GENERATOR STATE */
#define RING_UP_TAU   24.0  /* samples */
#define GAIN          4.0   /* integrated point = GAIN * trace mean */
#define T1_SAMPLES    5120.0

typedef struct {
    int ready;
    int nstates;
    zqm_rng_t rng;
    double steady_i[3];   /* steady-state response, trace units */
    double steady_q[3];
    double noise_white;   /* per-sample sigma, trace units */
    double noise_axis;    /* per-sample sigma along the axis */
    double axis_i;
    double axis_q;
    double noise_factor[3];
    double mean_i[3];     /* integrated, digitizer units */
    double mean_q[3];
    double major_sigma;
    double minor_sigma;
    unsigned int words[12];
} gen_channel_t;

static gen_channel_t gen[ZQM_CHANNELS];

static double ring_up_mean(void)
{
    double acc = 0.0;
    for (int n = 0; n < ZQM_TRACE_LEN; n++)
        acc += 1.0 - exp(-n / RING_UP_TAU);
    return acc / ZQM_TRACE_LEN;
}

static int round_clamp(double v, int lo, int hi)
{
    double r = floor(v + 0.5);
    if (r < lo)
        return lo;
    if (r > hi)
        return hi;
    return (int)r;
}

/* ENCODING */
static void encode_state(unsigned int *w, double mu_i, double mu_q, double c11, double c12,
                         double c22, double prior)
{
    /* precision matrix and its lower Cholesky factor */
    double det = c11 * c22 - c12 * c12;
    double p11 = c22 / det, p12 = -c12 / det, p22 = c11 / det;
    double l11 = sqrt(p11);
    double l21 = p12 / l11;
    double l22 = sqrt(p22 - l21 * l21);

    double max_l = fmax(fabs(l11), fmax(fabs(l21), fabs(l22)));
    int shift = (int)floor(log2(32767.0 / (max_l * 65536.0)));
    if (shift < 0)
        shift = 0;
    if (shift > 31)
        shift = 31;
    double unit = ldexp(1.0, 16 + shift);
    int m11 = round_clamp(l11 * unit, -32768, 32767);
    int m21 = round_clamp(l21 * unit, -32768, 32767);
    int m22 = round_clamp(l22 * unit, -32768, 32767);

    double q11 = m11 / unit, q22 = m22 / unit;
    double k_nat = log(prior) + log(q11 * q22) - log(2.0 * ZQM_PI);
    int k = round_clamp(k_nat * 1024.0, -(1 << 19), (1 << 19) - 1);

    int mi = round_clamp(mu_i, -32768, 32767);
    int mq = round_clamp(mu_q, -32768, 32767);
    w[0] = ((unsigned int)mi & 0xffffu) | (((unsigned int)mq & 0xffffu) << 16);
    w[1] = ((unsigned int)m11 & 0xffffu) | (((unsigned int)m21 & 0xffffu) << 16);
    w[2] = ((unsigned int)m22 & 0xffffu) | ((unsigned int)shift << 16);
    w[3] = (unsigned int)k & 0xfffffu;
}

static void state_cov(const gen_channel_t *g, int s, double *c11, double *c12, double *c22)
{
    /* mean of N samples, times GAIN, plus rounding of the trace and the point */
    double f = g->noise_factor[s];
    double white = f * f * g->noise_white * g->noise_white;
    double axis = f * f * g->noise_axis * g->noise_axis;
    double scale = GAIN * GAIN / ZQM_TRACE_LEN;
    double quant = scale / 12.0 + 1.0 / 12.0;
    *c11 = scale * (white + axis * g->axis_i * g->axis_i) + quant;
    *c22 = scale * (white + axis * g->axis_q * g->axis_q) + quant;
    *c12 = scale * axis * g->axis_i * g->axis_q;
}

int zqm_gen_channel(unsigned long long seed, int channel, int nstates, double cond,
                    unsigned int words[12])
{
    if (channel < 0 || channel >= ZQM_CHANNELS || nstates < 2 || nstates > 3 || !(cond >= 1.0))
        return -1;
    gen_channel_t *g = &gen[channel];
    memset(g, 0, sizeof(*g));
    rng_seed(&g->rng, seed * 1000003ULL + (uint64_t)channel);
    zqm_rng_t *r = &g->rng;
    g->nstates = nstates;

    /* noise: white plus a component along a random axis for the condition number */
    double minor = 120.0 + 120.0 * zqm_rng_uniform(r);   /* integrated sigma */
    double scale = GAIN * GAIN / ZQM_TRACE_LEN;
    double quant = scale / 12.0 + 1.0 / 12.0;
    g->noise_white = sqrt((minor * minor - quant) / scale);
    double axis_var = (cond - 1.0) * minor * minor;
    g->noise_axis = sqrt(axis_var / scale);
    double angle = 2.0 * ZQM_PI * zqm_rng_uniform(r);
    g->axis_i = cos(angle);
    g->axis_q = sin(angle);
    g->major_sigma = sqrt(cond) * minor;
    g->minor_sigma = minor;
    for (int s = 0; s < 3; s++)
        g->noise_factor[s] = (s == 0) ? 1.0 : 0.85 + 0.3 * zqm_rng_uniform(r);
    /* the condition number holds for state 0 exactly and for the others because the
     * factor scales both eigenvalues (the rounding terms aside) */

    /* state responses on a circle around a random centre */
    double centre_i = 4000.0 * (2.0 * zqm_rng_uniform(r) - 1.0);
    double centre_q = 4000.0 * (2.0 * zqm_rng_uniform(r) - 1.0);
    double radius = minor * (2.5 + 2.5 * zqm_rng_uniform(r));
    double phase = 2.0 * ZQM_PI * zqm_rng_uniform(r);
    double ring = ring_up_mean();
    for (int s = 0; s < nstates; s++) {
        double a = phase + 2.0 * ZQM_PI * s / nstates;
        g->mean_i[s] = centre_i + radius * cos(a);
        g->mean_q[s] = centre_q + radius * sin(a);
        g->steady_i[s] = g->mean_i[s] / (GAIN * ring);
        g->steady_q[s] = g->mean_q[s] / (GAIN * ring);
    }

    /* channel fields */
    int three = nstates == 3;
    int leak_enable = three && (seed & 1);
    int bit_value;
    if (!three)
        bit_value = (zqm_rng_next(r) & 1) ? 0x1 : 0x2;
    else if (leak_enable)
        bit_value = 0x6;
    else {
        static const int patterns[6] = {0x1, 0x2, 0x3, 0x4, 0x5, 0x6};
        bit_value = patterns[zqm_rng_next(r) % 6];
    }
    int llr_scale = 64 + (int)(zqm_rng_next(r) % 960);
    int leak_threshold = (int)(zqm_rng_next(r) % 65) - 32;   /* -2 to 2 nat */

    unsigned int w[12];
    memset(w, 0, sizeof(w));
    for (int s = 0; s < 3; s++) {
        int u = s < nstates ? s : 0;
        double c11, c12, c22;
        state_cov(g, u, &c11, &c12, &c22);
        encode_state(&w[4 * s], g->mean_i[u], g->mean_q[u], c11, c12, c22, 1.0 / nstates);
    }
    unsigned int field_a = (unsigned int)three | ((unsigned int)leak_enable << 1) |
                           ((unsigned int)bit_value << 2);
    w[2] |= field_a << 21;
    w[3] |= ((unsigned int)llr_scale & 0x3ffu) << 20;
    if (three)
        w[11] |= ((unsigned int)leak_threshold & 0xfffu) << 20;
    else
        memset(&w[8], 0, 4 * sizeof(unsigned int));

    memcpy(g->words, w, sizeof(w));
    memcpy(words, w, sizeof(w));
    g->ready = 1;
    return 0;
}

/* TRACES */
int zqm_gen_trace(int channel, int trace_i[256], int trace_q[256], int *i, int *q,
                  int *prepared_state)
{
    return zqm_gen_trace_state(channel, -1, trace_i, trace_q, i, q, prepared_state);
}

int zqm_gen_trace_state(int channel, int want_state, int trace_i[256], int trace_q[256], int *i,
                        int *q, int *prepared_state)
{
    if (channel < 0 || channel >= ZQM_CHANNELS || !gen[channel].ready)
        return -1;
    gen_channel_t *g = &gen[channel];
    zqm_rng_t *r = &g->rng;
    int state;
    if (want_state < 0)
        state = (int)(zqm_rng_next(r) % (uint64_t)g->nstates);
    else
        state = want_state < g->nstates ? want_state : g->nstates - 1;

    /* T1 decay to the next lower state at an exponential time */
    int decay_at = ZQM_TRACE_LEN;
    if (state > 0) {
        double t = -T1_SAMPLES * log(1.0 - zqm_rng_uniform(r));
        if (t < ZQM_TRACE_LEN)
            decay_at = (int)t;
    }

    double zi = 0.0, zq = 0.0, acc_i = 0.0, acc_q = 0.0;
    int now = state;
    for (int n = 0; n < ZQM_TRACE_LEN; n++) {
        if (n == decay_at)
            now = state - 1;
        double a = 1.0 - exp(-1.0 / RING_UP_TAU);
        zi += a * (g->steady_i[now] - zi);
        zq += a * (g->steady_q[now] - zq);
        double f = g->noise_factor[state];
        double axis = f * g->noise_axis * zqm_rng_normal(r);
        double si = zi + f * g->noise_white * zqm_rng_normal(r) + axis * g->axis_i;
        double sq = zq + f * g->noise_white * zqm_rng_normal(r) + axis * g->axis_q;
        int ri = round_clamp(si, -32768, 32767);
        int rq = round_clamp(sq, -32768, 32767);
        if (trace_i)
            trace_i[n] = ri;
        if (trace_q)
            trace_q[n] = rq;
        acc_i += ri;
        acc_q += rq;
    }

    /* boxcar integration */
    *i = round_clamp(GAIN * acc_i / ZQM_TRACE_LEN, -32768, 32767);
    *q = round_clamp(GAIN * acc_q / ZQM_TRACE_LEN, -32768, 32767);
    if (prepared_state)
        *prepared_state = state;
    return 0;
}

int zqm_gen_shot(int channel, int *i, int *q, int *prepared_state)
{
    return zqm_gen_trace(channel, 0, 0, i, q, prepared_state);
}

int zqm_gen_wide_point(int channel, int *i, int *q)
{
    if (channel < 0 || channel >= ZQM_CHANNELS || !gen[channel].ready)
        return -1;
    gen_channel_t *g = &gen[channel];
    zqm_rng_t *r = &g->rng;
    int s = (int)(zqm_rng_next(r) % (uint64_t)g->nstates);
    double reach = 80.0 * g->major_sigma * sqrt(zqm_rng_uniform(r));
    double a = 2.0 * ZQM_PI * zqm_rng_uniform(r);
    *i = round_clamp(g->mean_i[s] + reach * cos(a), -32768, 32767);
    *q = round_clamp(g->mean_q[s] + reach * sin(a), -32768, 32767);
    return 0;
}

int zqm_gen_boundary_point(int channel, int *i, int *q)
{
    if (channel < 0 || channel >= ZQM_CHANNELS || !gen[channel].ready)
        return -1;
    gen_channel_t *g = &gen[channel];
    zqm_rng_t *r = &g->rng;
    int a = (int)(zqm_rng_next(r) % (uint64_t)g->nstates);
    int b = (a + 1 + (int)(zqm_rng_next(r) % (uint64_t)(g->nstates - 1))) % g->nstates;
    double t = zqm_rng_uniform(r);
    double spread = g->minor_sigma * 2.0 * zqm_rng_uniform(r);
    *i = round_clamp(g->mean_i[a] + t * (g->mean_i[b] - g->mean_i[a]) +
                         spread * zqm_rng_normal(r), -32768, 32767);
    *q = round_clamp(g->mean_q[a] + t * (g->mean_q[b] - g->mean_q[a]) +
                         spread * zqm_rng_normal(r), -32768, 32767);
    return 0;
}

/* ACCURACY */
static struct {
    long long shots;
    long long checked;
    long long misses;
    long long misses_outside;   /* points beyond 64 sigma of some state */
    long long sign_misses;
    double worst;
    double worst_outside;
} acc;

void zqm_accuracy_reset(void)
{
    memset(&acc, 0, sizeof(acc));
}

double zqm_accuracy_worst(void)
{
    return acc.worst;
}

static int outside_budget(const unsigned int words[12], int i, int q)
{
    zqm_params_t p;
    zqm_unpack(words, &p);
    int used = p.three_states ? 3 : 2;
    for (int s = 0; s < used; s++) {
        long long y1, y2;
        zqm_likelihood(words, s, i, q, &y1, &y2, 0);
        double norm = sqrt((double)y1 * y1 + (double)y2 * y2) / 65536.0;
        if (norm > 64.0)
            return 1;
    }
    return 0;
}

int zqm_accuracy_check(const unsigned int words[12], int i, int q, int llr_hw)
{
    double ref = zqm_llr_double(words, i, q);
    acc.shots++;
    int miss = 0;
    if (fabs(ref) < 8.0 * 15.0) {
        double err = fabs(llr_hw - ref);
        int outside = outside_budget(words, i, q);
        acc.checked++;
        if (outside) {
            if (err > acc.worst_outside)
                acc.worst_outside = err;
        } else if (err > acc.worst) {
            acc.worst = err;
        }
        if (err > 1.0) {
            miss = 1;
            if (outside)
                acc.misses_outside++;
        }
    }
    if (fabs(ref) > 1.0 && ((ref < 0) != (llr_hw < 0))) {
        miss = 1;
        acc.sign_misses++;
    }
    acc.misses += miss;
    return miss;
}

int zqm_accuracy_summary(void)
{
    printf("accuracy: %lld shots, %lld checked, %lld misses (%lld beyond 64 sigma, %lld sign), "
           "worst %.4f LSB within 64 sigma, %.4f LSB beyond\n",
           acc.shots, acc.checked, acc.misses, acc.misses_outside, acc.sign_misses, acc.worst,
           acc.worst_outside);
    fflush(stdout);
    return (int)acc.misses;
}

/* DUMP */
static FILE *dump_file;
static long long dump_count;

int zqm_dump_open(const char *path)
{
    if (dump_file)
        fclose(dump_file);
    dump_file = fopen(path, "w");
    dump_count = 0;
    if (!dump_file)
        return -1;
    fprintf(dump_file, "# zqm shot dump: shot ch ns scale, st bit mu_i mu_q l11 l21 l22 k_nat, "
                       "iq i q hw llr hard\n");
    return 0;
}

int zqm_dump_shot(int channel, const unsigned int words[12], int i, int q, int llr_hw,
                  int hard_hw)
{
    if (!dump_file)
        return -1;
    zqm_params_t p;
    zqm_unpack(words, &p);
    int used = p.three_states ? 3 : 2;
    fprintf(dump_file, "shot %lld ch %d ns %d scale %.17g", dump_count++, channel, used,
            p.llr_scale / 256.0);
    for (int s = 0; s < used; s++) {
        const zqm_state_t *st = &p.state[s];
        double unit = ldexp(1.0, -(16 + st->shift));
        fprintf(dump_file, " st %d %d %d %.17g %.17g %.17g %.17g", (p.bit_value >> s) & 1,
                st->mu_i, st->mu_q, st->m11 * unit, st->m21 * unit, st->m22 * unit,
                st->k / 1024.0);
    }
    fprintf(dump_file, " iq %d %d hw %d %d\n", (int)(int16_t)i, (int)(int16_t)q, llr_hw,
            hard_hw);
    return 0;
}

void zqm_dump_close(void)
{
    if (dump_file)
        fclose(dump_file);
    dump_file = 0;
}
