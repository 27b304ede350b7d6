#include <stdio.h>
#include <stdlib.h>

#include "zq_model.h"
#include "zq_model_adc.h"

/* usage: merge_flood ALIGN GROUPS GROUP LAG STRAYS
 * Runs the ADC model through an OVERRUN flood and writes what check_merge_flood.py
 * replays: every offered trigger ("offer CYCLE FEEDLINE S TAKEN") and every
 * feedback record ("fb CYCLE FEEDLINE SHOT"). Every feedline has windows of 240
 * samples and ALIGN. Feedline 0 runs zero-gap windows and is offered a full-mask
 * trigger in every cycle in which a window runs and the next is more than 16
 * cycles away. Feedlines 1 to 3 run GROUPS groups of GROUP zero-gap windows,
 * ending LAG cycles before feedline 0's, with a pause of two windows between
 * groups. With STRAYS set, every other window of feedlines 1 to 3 that does not
 * end a group gets an OVERRUN trigger 30 cycles before the next window. */
#define CYCLES 4000
#define WINDOW 240

static void idle(unsigned long long c)
{
    int x[4];
    zqma_step(c);
    for (int f = 0; f < ZQMA_FEEDLINES; f++) {
        zqma_sample_word(f, c, x);
        zqma_feedback(f, c, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    }
}

int main(int argc, char **argv)
{
    if (argc != 6) {
        fprintf(stderr, "usage: merge_flood ALIGN GROUPS GROUP LAG STRAYS\n");
        return 2;
    }
    int align = atoi(argv[1]), groups = atoi(argv[2]), group = atoi(argv[3]);
    int lag = atoi(argv[4]), strays = atoi(argv[5]);
    int windows = groups * group;

    /* checks on channels 0 to 23 and data on 24 to 31, mixtures in the shadow bank and a
     * swap that completes at once */
    zqma_reset();
    zqma_gen_noise(7, 0.5, 20.0);
    for (int c = 0; c < ZQMA_CHANNELS; c++) {
        unsigned int words[12];
        unsigned int role = c < 24 ? 0u : 1u << 16;
        zqma_write_map(c, 0x80000000u | role | ((unsigned)(c < 24 ? c : c - 24) << 8) |
                              (unsigned)c);
        zqm_gen_channel(3, c, 2, 4.0, words);
        for (int st = 0; st < 3; st++)
            for (int w = 0; w < 4; w++)
                zqma_write_param(c, st, w, words[4 * st + w]);
        zqma_write_out_shift(c, 19);
        zqma_write_tap(c / 8, 0, c % 8, 8738);
    }
    for (int f = 0; f < ZQMA_FEEDLINES; f++)
        zqma_write_feedline(f, 4u | (60u << 8) | ((unsigned)align << 24));
    zqma_write_timeout(0xffffff);
    idle(0);
    zqma_swap_write(0);
    for (unsigned long long c = 1; c < 6; c++)
        idle(c);
    zqma_swap_resolve(0, 3);
    idle(6);
    zqma_swap_seen(6, 0);
    zqma_restart();
    zqma_enable(1);

    /* next window start and windows taken, per feedline */
    unsigned long long start[ZQMA_FEEDLINES];
    int taken[ZQMA_FEEDLINES] = {0};
    for (int f = 0; f < ZQMA_FEEDLINES; f++)
        start[f] = 4 * (100ull + (f == 0 ? (unsigned)lag : 0)) + 4 - WINDOW;

    for (unsigned long long c = 7; c < CYCLES; c++) {
        zqma_step(c);
        for (int f = 0; f < ZQMA_FEEDLINES; f++) {
            int room = zqma_room(f);
            unsigned long long at = (start[f] - (unsigned)align) / 4;
            int lane = (int)((start[f] - (unsigned)align) % 4);
            int more = f == 0 ? c < CYCLES / 2 : taken[f] < windows;
            unsigned long long s = 0;
            int offer = 0;
            if (more && c == at) {
                s = start[f];
                offer = 1;
                if (room) {
                    taken[f]++;
                    start[f] += WINDOW;
                    if (f != 0 && taken[f] % group == 0)
                        start[f] += 2 * WINDOW;
                } else {
                    start[f] += 4;
                }
            } else if (f == 0 && taken[0] && more && at > c + 16) {
                s = 4 * c + c % 4 + (unsigned)align;
                lane = (int)(c % 4);
                offer = 1;
            } else if (f != 0 && strays && more && taken[f] % group && taken[f] % 2 == f % 2 &&
                       c + 30 == at) {
                s = 4 * c + (unsigned)align;
                lane = 0;
                offer = 1;
            }
            if (!offer)
                continue;
            printf("offer %llu %d %llu %d\n", c, f, s, room);
            if (room)
                zqma_trigger(f, c, lane, 0xff, f == 0 ? 0xffff : taken[f] - 1, 0, 0);
        }

        int x[4];
        for (int f = 0; f < ZQMA_FEEDLINES; f++)
            zqma_sample_word(f, c, x);

        /* every record answered as the model awaits it */
        for (int f = 0; f < ZQMA_FEEDLINES; f++) {
            int channel, round, status, llr, leak, bank;
            unsigned int shot;
            unsigned long long timestamp;
            if (zqma_expected(f, c, &channel, &round, &shot, &timestamp, &status, &llr, &leak,
                              &bank)) {
                zqma_feedback(f, c, 1, channel, channel, round, shot, timestamp, status, llr,
                              llr < 0, leak,
                              status == ZQM_ST_UNMAPPED || status == ZQM_ST_OVERRUN, bank);
                printf("fb %llu %d %u\n", c, f, shot);
            } else {
                zqma_feedback(f, c, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
            }
        }
    }
    if (zqma_errors()) {
        fprintf(stderr, "merge_flood: %d model errors, the last: %s\n", zqma_errors(),
                zqma_last_error());
        return 1;
    }
    return 0;
}
