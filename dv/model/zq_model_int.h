#ifndef ZQ_MODEL_INT_H
#define ZQ_MODEL_INT_H

#include <stdint.h>

/* DECODED PARAMETERS */
typedef struct {
    int mu_i;
    int mu_q;
    int m11;
    int m21;
    int m22;
    int shift;
    int k;
} zqm_state_t;

typedef struct {
    zqm_state_t state[3];
    int three_states;
    int leak_enable;
    int bit_value;
    int llr_scale;
    int leak_threshold;
} zqm_params_t;

int64_t zqm_sext(uint64_t value, int bits);
void zqm_unpack(const unsigned int words[12], zqm_params_t *p);
double zqm_state_real(const zqm_state_t *st, double i, double q);
double zqm_llr_nats(const unsigned int words[12], int i, int q);

/* PRNG */
typedef struct {
    uint64_t s;
} zqm_rng_t;

uint64_t zqm_rng_next(zqm_rng_t *r);
double zqm_rng_uniform(zqm_rng_t *r);
double zqm_rng_normal(zqm_rng_t *r);

#endif
