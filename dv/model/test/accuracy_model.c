#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "zq_model.h"

/* usage: accuracy_model [SHOTS] [DUMP]
 * SHOTS points of each kind (cloud shots, boundary points, wide points; default
 * 100000), spread over 2 and 3 states, condition numbers 1, 10 and 100 and
 * several seeds, one seed per set with the largest LLR scale. DUMP writes every
 * 10th point for check_llr_scipy.py. */
int main(int argc, char **argv)
{
    long total = argc > 1 ? atol(argv[1]) : 100000;
    const char *dump = argc > 2 ? argv[2] : 0;
    static const double conds[3] = {1.0, 10.0, 100.0};
    const int seeds = 4;
    long per_config = total / (2 * 3 * seeds);
    if (per_config < 1)
        per_config = 1;
    if (dump && zqm_dump_open(dump)) {
        fprintf(stderr, "accuracy_model: cannot write %s\n", dump);
        return 2;
    }

    int failed_configs = 0, configs = 0;
    long dumped = 0, checked = 0, points = 0;
    double worst = 0.0;
    for (int nstates = 2; nstates <= 3; nstates++) {
        for (int c = 0; c < 3; c++) {
            for (int seed = 1; seed <= seeds; seed++) {
                unsigned int w[12];
                int channel = (nstates * 16 + c * 4 + seed) & 0xff;
                zqm_gen_channel(1000ULL * nstates + 100ULL * c + (unsigned long long)seed,
                                channel, nstates, conds[c], w);
                if (seed == seeds)
                    w[3] |= 0x3ffu << 20;
                zqm_accuracy_reset();
                long misses = 0;
                for (long k = 0; k < 3 * per_config; k++) {
                    int i, q, state, leak;
                    if (k < per_config)
                        zqm_gen_shot(channel, &i, &q, &state);
                    else if (k < 2 * per_config)
                        zqm_gen_boundary_point(channel, &i, &q);
                    else
                        zqm_gen_wide_point(channel, &i, &q);
                    int llr = zqm_classify(w, i, q, &leak);
                    double ref = zqm_llr_double(w, i, q);
                    if (fabs(ref) < 120.0)
                        checked++;
                    points++;
                    if (zqm_accuracy_check(w, i, q, llr)) {
                        if (misses++ < 3)
                            printf("  miss: ch %d i %d q %d llr %d double %.4f\n", channel, i,
                                   q, llr, ref);
                    }
                    if (dump && k % 10 == 0) {
                        zqm_dump_shot(channel, w, i, q, llr, llr < 0);
                        dumped++;
                    }
                }
                printf("states %d cond %5.1f seed %d scale %.3f: ", nstates, conds[c], seed,
                       ((w[3] >> 20) & 0x3ff) / 256.0);
                configs++;
                if (zqm_accuracy_summary())
                    failed_configs++;
                if (zqm_accuracy_worst() > worst)
                    worst = zqm_accuracy_worst();
            }
        }
    }
    if (dump) {
        zqm_dump_close();
        printf("dumped %ld points to %s\n", dumped, dump);
    }
    printf("accuracy over all: %ld points, %ld under 15 nat, worst %.4f LSB within 64 sigma\n",
           points, checked, worst);
    printf("accuracy: %d passed, %d failed\n", configs - failed_configs, failed_configs);
    return failed_configs ? 1 : 0;
}
