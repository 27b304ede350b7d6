#include <math.h>
#include <stdint.h>
#include <string.h>

#include "zq_model.h"
#include "zq_model_fe.h"
#include "zq_model_int.h"

#define FE_PI 3.14159265358979323846

/* ARITHMETIC */
static int64_t asr(int64_t v, int s)
{
    /* floor division, so negative values round as an arithmetic shift does */
    if (s <= 0)
        return v;
    return v >= 0 ? v >> s : -(((-v) - 1) >> s) - 1;
}

static int64_t clamp64(int64_t v, int64_t lo, int64_t hi)
{
    return v < lo ? lo : (v > hi ? hi : v);
}

static int sext16(unsigned int v)
{
    return (int)(int16_t)(uint16_t)(v & 0xffffu);
}

/* NCO */
static int qw_table[256];
static int qw_ready;

static void make_qw(void)
{
    for (int j = 0; j < 256; j++)
        qw_table[j] = (int)floor(32767.0 * sin((j + 0.5) * FE_PI / 512.0) + 0.5);
    qw_ready = 1;
}

int zqm_fe_qw(int j)
{
    if (!qw_ready)
        make_qw();
    return (j >= 0 && j < 256) ? qw_table[j] : 0;
}

void zqm_fe_lo(unsigned int phase, int *sin_out, int *cos_out)
{
    if (!qw_ready)
        make_qw();
    uint32_t p = phase;
    int j = (int)((p >> 22) & 0xff);
    int64_t u = (int64_t)((p >> 10) & 0xfff) - 2048;
    int64_t d = asr(u * 25736 + (1 << 13), 14);
    int64_t s = qw_table[j];
    int64_t c = qw_table[255 - j];
    int64_t sq = s + asr(d * c + (1 << 19), 20);
    int64_t cq = c - asr(d * s + (1 << 19), 20);

    int64_t sn, cs;
    switch (p >> 30) {
    case 0:
        sn = sq;
        cs = cq;
        break;
    case 1:
        sn = cq;
        cs = -sq;
        break;
    case 2:
        sn = -sq;
        cs = -cq;
        break;
    default:
        sn = -cq;
        cs = sq;
        break;
    }
    *sin_out = (int)clamp64(sn, -32767, 32767);
    *cos_out = (int)clamp64(cs, -32767, 32767);
}

void zqm_fe_mix(int x, unsigned int phase, int *mi, int *mq)
{
    int sn, cs;
    zqm_fe_lo(phase, &sn, &cs);
    *mi = (int)asr((int64_t)x * cs + (1 << 12), 13);
    *mq = (int)asr((int64_t)x * -sn + (1 << 12), 13);
}

int zqm_fe_output(long long value, int shift)
{
    int64_t r = shift > 0 ? (int64_t)1 << (shift - 1) : 0;
    return (int)clamp64(asr((int64_t)value + r, shift), -32768, 32767);
}

/* WINDOW */
static int settings_ok(int decim, int boxcars, int kernel_len, int shift)
{
    int w = decim * boxcars;
    return decim >= ZQM_FE_D_MIN && decim <= ZQM_FE_D_MAX && boxcars >= 1 && boxcars <= 1200 &&
           w >= ZQM_FE_W_MIN && w <= ZQM_FE_W_MAX && kernel_len >= 1 &&
           kernel_len <= ZQM_FE_TAPS && shift >= 0 && shift <= ZQM_FE_SHIFT_MAX;
}

int zqm_fe_window_tone(const int *x, int decim, int boxcars, unsigned int freq,
                       unsigned int phase, const int *taps_i, const int *taps_q,
                       int kernel_len, int shift, int *i, int *q, long long *re,
                       long long *im)
{
    if (!settings_ok(decim, boxcars, kernel_len, shift))
        return -1;
    int64_t acc_re = 0, acc_im = 0;
    uint32_t p = phase;
    for (int k = 0; k < boxcars; k++) {
        int64_t bi = 0, bq = 0;
        for (int n = 0; n < decim; n++) {
            int mi, mq;
            zqm_fe_mix(x[k * decim + n], p, &mi, &mq);
            bi += mi;
            bq += mq;
            p += (uint32_t)freq;
        }
        int tap = k < kernel_len - 1 ? k : kernel_len - 1;
        int64_t wi = taps_i[tap], wq = taps_q[tap];
        acc_re += bi * wi - bq * wq;
        acc_im += bi * wq + bq * wi;
    }
    if (re)
        *re = acc_re;
    if (im)
        *im = acc_im;
    *i = zqm_fe_output(acc_re, shift);
    *q = zqm_fe_output(acc_im, shift);
    return 0;
}

void zqm_fe_window_tone_double(const int *x, int decim, int boxcars, unsigned int freq,
                               unsigned int phase, const int *taps_i, const int *taps_q,
                               int kernel_len, double *re, double *im)
{
    double acc_re = 0.0, acc_im = 0.0;
    for (int k = 0; k < boxcars; k++) {
        double bi = 0.0, bq = 0.0;
        for (int n = 0; n < decim; n++) {
            long long index = (long long)k * decim + n;
            double cycles = fmod((double)phase + (double)freq * (double)index, 4294967296.0);
            double theta = 2.0 * FE_PI * cycles / 4294967296.0;
            double scale = 32767.0 * x[index] / 8192.0;
            bi += scale * cos(theta);
            bq -= scale * sin(theta);
        }
        int tap = k < kernel_len - 1 ? k : kernel_len - 1;
        acc_re += bi * taps_i[tap] - bq * taps_q[tap];
        acc_im += bi * taps_q[tap] + bq * taps_i[tap];
    }
    *re = acc_re;
    *im = acc_im;
}

/* FEEDLINE STATE */
#define RING_SAMPLES 8192
#define MAX_WINDOWS  16
#define MAX_RESULTS  64

typedef struct {
    uint64_t start;
    int bank;
    int decim;
    int boxcars;
    unsigned int freq[ZQM_FE_TONES];
    unsigned int phase[ZQM_FE_TONES];
} fe_window_t;

typedef struct {
    int bank;
    int i[ZQM_FE_TONES];
    int q[ZQM_FE_TONES];
    uint64_t last_cycle;
    uint64_t start;
} fe_result_t;

static struct {
    int decim;
    int boxcars;
    int align;
    unsigned int freq[ZQM_FE_TONES];
    unsigned int phase[ZQM_FE_TONES];
    int kernel_len[ZQM_FE_BANKS];
    int shift[ZQM_FE_BANKS][ZQM_FE_TONES];
    int taps_i[ZQM_FE_BANKS][ZQM_FE_TONES][ZQM_FE_TAPS];
    int taps_q[ZQM_FE_BANKS][ZQM_FE_TONES][ZQM_FE_TAPS];

    uint64_t next_cycle;
    uint64_t end;
    int ring[RING_SAMPLES];
    fe_window_t windows[MAX_WINDOWS];
    int windows_used;
    fe_result_t results[MAX_RESULTS];
    int results_head;
    int results_used;
} fe = {.decim = 4, .boxcars = 60, .kernel_len = {1, 1}};

void zqm_fe_reset(void)
{
    fe.next_cycle = 0;
    fe.end = 0;
    fe.windows_used = 0;
    fe.results_head = 0;
    fe.results_used = 0;
    memset(fe.ring, 0, sizeof(fe.ring));
}

int zqm_fe_set_static(int decim, int boxcars, int align)
{
    if (!settings_ok(decim, boxcars, 1, 0) || align < 0 || align > 31)
        return -1;
    fe.decim = decim;
    fe.boxcars = boxcars;
    fe.align = align;
    return 0;
}

void zqm_fe_set_tone(int tone, unsigned int freq, unsigned int phase)
{
    if (tone < 0 || tone >= ZQM_FE_TONES)
        return;
    fe.freq[tone] = freq;
    fe.phase[tone] = phase;
}

void zqm_fe_set_kernel_len(int bank, int kernel_len)
{
    if (bank >= 0 && bank < ZQM_FE_BANKS)
        fe.kernel_len[bank] = kernel_len;
}

void zqm_fe_set_shift(int bank, int tone, int shift)
{
    if (bank >= 0 && bank < ZQM_FE_BANKS && tone >= 0 && tone < ZQM_FE_TONES)
        fe.shift[bank][tone] = shift;
}

void zqm_fe_tap_write(int bank, int tap, int tone, unsigned int wdata)
{
    if (bank < 0 || bank >= ZQM_FE_BANKS || tap < 0 || tap >= ZQM_FE_TAPS || tone < 0 ||
        tone >= ZQM_FE_TONES)
        return;
    fe.taps_i[bank][tone][tap] = sext16(wdata);
    fe.taps_q[bank][tone][tap] = sext16(wdata >> 16);
}

unsigned int zqm_fe_tap_read(int bank, int tap, int tone)
{
    if (bank < 0 || bank >= ZQM_FE_BANKS || tap < 0 || tap >= ZQM_FE_TAPS || tone < 0 ||
        tone >= ZQM_FE_TONES)
        return 0;
    return ((unsigned int)fe.taps_i[bank][tone][tap] & 0xffffu) |
           (((unsigned int)fe.taps_q[bank][tone][tap] & 0xffffu) << 16);
}

/* TRIGGERS */
int zqm_fe_trigger(unsigned long long cycle, int lane, int bank,
                   unsigned long long *timestamp)
{
    uint64_t start = 4 * (uint64_t)cycle + (uint64_t)(lane & 3) + (uint64_t)fe.align;
    *timestamp = start;
    if (start < fe.end)
        return 1;
    fe.end = start + (uint64_t)fe.decim * (uint64_t)fe.boxcars;
    if (fe.windows_used < MAX_WINDOWS) {
        fe_window_t *w = &fe.windows[fe.windows_used++];
        w->start = start;
        w->bank = bank & 1;
        w->decim = fe.decim;
        w->boxcars = fe.boxcars;
        memcpy(w->freq, fe.freq, sizeof(w->freq));
        memcpy(w->phase, fe.phase, sizeof(w->phase));
    }
    return 0;
}

/* SAMPLES AND WINDOWS */
static void finish_window(const fe_window_t *w)
{
    static int x[ZQM_FE_W_MAX];
    int samples = w->decim * w->boxcars;
    for (int n = 0; n < samples; n++)
        x[n] = fe.ring[(w->start + (uint64_t)n) % RING_SAMPLES];

    fe_result_t r;
    r.bank = w->bank;
    r.start = w->start;
    r.last_cycle = (w->start + (uint64_t)samples - 1) / 4;
    for (int t = 0; t < ZQM_FE_TONES; t++) {
        int len = fe.kernel_len[w->bank];
        if (len < 1)
            len = 1;
        if (len > ZQM_FE_TAPS)
            len = ZQM_FE_TAPS;
        zqm_fe_window_tone(x, w->decim, w->boxcars, w->freq[t], w->phase[t],
                           fe.taps_i[w->bank][t], fe.taps_q[w->bank][t], len,
                           fe.shift[w->bank][t], &r.i[t], &r.q[t], 0, 0);
    }
    if (fe.results_used < MAX_RESULTS) {
        fe.results[(fe.results_head + fe.results_used) % MAX_RESULTS] = r;
        fe.results_used++;
    }
}

int zqm_fe_word(unsigned long long cycle, int x0, int x1, int x2, int x3)
{
    if (cycle != fe.next_cycle)
        return -1;
    fe.next_cycle = cycle + 1;
    uint64_t base = 4 * (uint64_t)cycle;
    const int x[4] = {x0, x1, x2, x3};
    for (int l = 0; l < 4; l++)
        fe.ring[(base + (uint64_t)l) % RING_SAMPLES] = (int)zqm_sext((uint64_t)x[l], 14);

    int ended = 0;
    while (fe.windows_used > 0) {
        const fe_window_t *w = &fe.windows[0];
        uint64_t last = w->start + (uint64_t)w->decim * (uint64_t)w->boxcars - 1;
        if (last > base + 3)
            break;
        finish_window(w);
        ended++;
        fe.windows_used--;
        memmove(&fe.windows[0], &fe.windows[1], (size_t)fe.windows_used * sizeof(fe.windows[0]));
    }
    return ended;
}

int zqm_fe_result(int *bank, int i[8], int q[8], unsigned long long *last_cycle,
                  unsigned long long *timestamp)
{
    if (fe.results_used == 0)
        return -1;
    const fe_result_t *r = &fe.results[fe.results_head];
    *bank = r->bank;
    for (int t = 0; t < ZQM_FE_TONES; t++) {
        i[t] = r->i[t];
        q[t] = r->q[t];
    }
    *last_cycle = r->last_cycle;
    *timestamp = r->start;
    fe.results_head = (fe.results_head + 1) % MAX_RESULTS;
    fe.results_used--;
    return 0;
}

int zqm_fe_pending(void)
{
    return fe.windows_used;
}

int zqm_fe_ready(void)
{
    return fe.results_used;
}

unsigned long long zqm_fe_window_end(void)
{
    return fe.end;
}

/* RAW SAMPLE GENERATOR */
#define GEN_TRACE ZQM_TRACE_LEN

static struct {
    int ready;
    zqm_rng_t rng;
    unsigned int freq[ZQM_FE_TONES];
    unsigned int offset[ZQM_FE_TONES];
    double gain;
    double noise;
    uint64_t start;
    int samples;
    int trace_i[ZQM_FE_TONES][GEN_TRACE];
    int trace_q[ZQM_FE_TONES][GEN_TRACE];
} gen_fe;

int zqm_fe_gen_setup(unsigned long long seed, int nstates, double cond,
                     const unsigned int freq[8], double gain, double noise)
{
    unsigned int words[12];
    for (int t = 0; t < ZQM_FE_TONES; t++)
        if (zqm_gen_channel(seed, t, nstates, cond, words))
            return -1;
    memset(&gen_fe, 0, sizeof(gen_fe));
    gen_fe.rng.s = seed * 0x9E3779B97F4A7C15ULL + 0x632BE59BD9B4E019ULL;
    if (!gen_fe.rng.s)
        gen_fe.rng.s = 1;
    for (int t = 0; t < ZQM_FE_TONES; t++) {
        gen_fe.freq[t] = freq[t];
        gen_fe.offset[t] = (unsigned int)(zqm_rng_next(&gen_fe.rng) >> 32);
    }
    gen_fe.gain = gain;
    gen_fe.noise = noise;
    gen_fe.ready = 1;
    return 0;
}

int zqm_fe_gen_shot(unsigned long long start, int samples, int states[8])
{
    if (!gen_fe.ready || samples < 1)
        return -1;
    for (int t = 0; t < ZQM_FE_TONES; t++) {
        int i, q, state;
        if (zqm_gen_trace(t, gen_fe.trace_i[t], gen_fe.trace_q[t], &i, &q, &state))
            return -1;
        states[t] = state;
    }
    gen_fe.start = start;
    gen_fe.samples = samples;
    return 0;
}

void zqm_fe_gen_word(unsigned long long cycle, int x[4])
{
    for (int l = 0; l < 4; l++) {
        uint64_t index = 4 * (uint64_t)cycle + (uint64_t)l;
        double v = gen_fe.noise * zqm_rng_normal(&gen_fe.rng);
        int inside = gen_fe.samples > 0 && index >= gen_fe.start &&
                     index < gen_fe.start + (uint64_t)gen_fe.samples;
        if (inside) {
            int n = (int)(((index - gen_fe.start) * GEN_TRACE) / (uint64_t)gen_fe.samples);
            for (int t = 0; t < ZQM_FE_TONES; t++) {
                uint32_t p = (uint32_t)((uint64_t)gen_fe.freq[t] * index) + gen_fe.offset[t];
                double theta = 2.0 * FE_PI * p / 4294967296.0;
                v += gen_fe.gain * (gen_fe.trace_i[t][n] * cos(theta) -
                                    gen_fe.trace_q[t][n] * sin(theta));
            }
        }
        double r = floor(v + 0.5);
        x[l] = (int)(r < -8192.0 ? -8192.0 : (r > 8191.0 ? 8191.0 : r));
    }
}
