/* Threshold adaptation figure */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "brc_model.h"

#define CODE_N 120
#define CODE_K 96
#define WIN 5
#define HYST 1
#define TAU_MIN 0
#define TAU_MAX 10
#define THRESHOLDS (TAU_MAX - TAU_MIN + 1)
#define CONTROLLER 0
#define WORDS_DEFAULT 6000
#define FIRST_SEED_DEFAULT 1

static const int probes[] = {0, 2, 3};
static const int starts[] = {TAU_MIN, TAU_MAX};

typedef struct {
    int reached;
    int tail_words;
    int tail_fails;
    int run_fails;
    int steps;
    int away;
} run_result;

static unsigned char *fail_table[THRESHOLDS];

static double percent(int part, int whole)
{
    return whole > 0 ? 100.0 * part / whole : 0.0;
}

/* Hard verdict of every word at every threshold of the range */
static int build_table(int first_seed, int words)
{
    int t;
    int w;
    int result;

    for (t = 0; t < THRESHOLDS; t++) {
        fail_table[t] = malloc((size_t)words);
        if (!fail_table[t]) {
            fprintf(stderr, "adapt figure: out of memory\n");
            return -1;
        }
        for (w = 0; w < words; w++) {
            result = brc_model_adapt_failures(BRC_MODEL_ADAPT_VALLEY, CODE_N, CODE_K,
                                              first_seed + w, 1, TAU_MIN + t);
            if (result < 0) {
                fprintf(stderr, "adapt figure: the model refused word %d at threshold %d\n", w,
                        TAU_MIN + t);
                return -1;
            }
            fail_table[t][w] = (unsigned char)result;
        }
        printf("adapt figure: verdicts of %d words at threshold %d\n", words, TAU_MIN + t);
        fflush(stdout);
    }
    return 0;
}

static int failures_between(int t, int first, int last)
{
    int w;
    int count = 0;

    for (w = first; w < last; w++) {
        count += fail_table[t - TAU_MIN][w];
    }
    return count;
}

/* One controller run, each word's verdict counted before the next word is decoded */
static int adapt_run(int probe, int start, int best, int words, run_result *out)
{
    int tau;
    int dir_up;
    int count;
    int fails;
    int last;
    int held;
    int windows;
    int probing;
    int bound_seen;
    int fail;
    int result;
    int w;

    memset(out, 0, sizeof(*out));
    out->reached = -1;
    brc_model_adapt_restart(CONTROLLER, 1, start, WIN, probe, HYST, TAU_MIN, TAU_MAX);
    for (w = 0; w < words; w++) {
        brc_model_adapt_state(CONTROLLER, &tau, &dir_up, &count, &fails, &last, &held, &windows,
                              &probing, &bound_seen);
        if (tau < TAU_MIN || tau > TAU_MAX) {
            fprintf(stderr, "adapt figure: threshold %d outside the range\n", tau);
            return -1;
        }
        fail = fail_table[tau - TAU_MIN][w];
        result = brc_model_adapt_event(CONTROLLER, tau, fail);
        if (!(result & BRC_MODEL_ADAPT_COUNTED)) {
            fprintf(stderr, "adapt figure: word %d not counted\n", w);
            return -1;
        }
        out->run_fails += fail;

        /* Count from the word after the first held window at the best threshold */
        if (out->reached >= 0) {
            out->tail_words++;
            out->tail_fails += fail;
            out->steps += (result & BRC_MODEL_ADAPT_CHANGED) != 0;
            out->away += tau != best;
        }
        brc_model_adapt_state(CONTROLLER, &tau, &dir_up, &count, &fails, &last, &held, &windows,
                              &probing, &bound_seen);
        if (out->reached < 0 && tau == best && !probing) {
            out->reached = w;
        }
    }
    return 0;
}

int main(int argc, char **argv)
{
    int words = WORDS_DEFAULT;
    int first_seed = FIRST_SEED_DEFAULT;
    int best = TAU_MIN;
    int best_fails;
    int fixed;
    int tail_fixed;
    int p;
    int s;
    int t;
    run_result run;

    /* Read the word count and the first channel seed */
    if (argc > 1) {
        words = atoi(argv[1]);
    }
    if (argc > 2) {
        first_seed = atoi(argv[2]);
    }
    if (words < 1 << (WIN + 4)) {
        fprintf(stderr, "adapt figure: at least %d words are needed\n", 1 << (WIN + 4));
        return 1;
    }
    printf("adapt figure: (%d, %d), valley channel, %d words from seed %d\n", CODE_N, CODE_K, words,
           first_seed);
    printf("adapt figure: WIN %d, HYST %d, range %d to %d\n", WIN, HYST, TAU_MIN, TAU_MAX);
    fflush(stdout);

    if (build_table(first_seed, words) != 0) {
        return 1;
    }

    /* Find the best fixed threshold over every word */
    best_fails = words + 1;
    for (t = TAU_MIN; t <= TAU_MAX; t++) {
        fixed = failures_between(t, 0, words);
        printf("adapt figure: fixed threshold %2d, hard failures %5.1f%% (%d)\n", t,
               percent(fixed, words), fixed);
        if (fixed < best_fails) {
            best = t;
            best_fails = fixed;
        }
    }
    printf("adapt figure: best fixed threshold %d\n", best);

    /* Run every probe period from each bound */
    for (p = 0; p < (int)(sizeof(probes) / sizeof(probes[0])); p++) {
        for (s = 0; s < (int)(sizeof(starts) / sizeof(starts[0])); s++) {
            if (adapt_run(probes[p], starts[s], best, words, &run) != 0) {
                return 1;
            }
            if (run.reached < 0) {
                fprintf(stderr, "adapt figure: PROBE %d from %d never held threshold %d\n",
                        probes[p], starts[s], best);
                return 1;
            }

            /* Compare with the best fixed threshold over the same words */
            tail_fixed = brc_model_adapt_failures(BRC_MODEL_ADAPT_VALLEY, CODE_N, CODE_K,
                                                  first_seed + run.reached + 1, run.tail_words,
                                                  best);
            if (tail_fixed != failures_between(best, run.reached + 1, words)) {
                fprintf(stderr, "adapt figure: fixed-threshold count %d disagrees with the table\n",
                        tail_fixed);
                return 1;
            }
            printf("adapt figure: PROBE %d from %2d: threshold %d first held at counted word %d "
                   "(from 0), then %5.1f%% hard failures (%d of %d words) against %5.1f%% (%d) "
                   "at the best fixed threshold, %d words away from %d in %d steps; "
                   "whole run %5.1f%%\n",
                   probes[p], starts[s], best, run.reached, percent(run.tail_fails, run.tail_words),
                   run.tail_fails, run.tail_words, percent(tail_fixed, run.tail_words), tail_fixed,
                   run.away, best, run.steps, percent(run.run_fails, words));
            fflush(stdout);
        }
    }

    for (t = 0; t < THRESHOLDS; t++) {
        free(fail_table[t]);
    }
    printf("adapt figure: done\n");
    return 0;
}
