/* Boracite-RS reference model */

#ifndef BRC_MODEL_H
#define BRC_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define BRC_MODEL_N_MAX 512
#define BRC_MODEL_PAR_MAX 48
#define BRC_MODEL_ETA_MAX 10
#define BRC_MODEL_SYM_BITS 10
#define BRC_MODEL_LLR_LEN (BRC_MODEL_N_MAX * BRC_MODEL_SYM_BITS)
#define BRC_MODEL_COEF_LEN (BRC_MODEL_PAR_MAX + 2)

/* Hard decoder results */
#define BRC_MODEL_CLEAN 0
#define BRC_MODEL_CORRECTED 1
#define BRC_MODEL_FAILED 2
#define BRC_MODEL_TOO_MANY_ERASURES 3

/* Channel kinds */
#define BRC_MODEL_CHANNEL_AWGN 0
#define BRC_MODEL_CHANNEL_BURST 1

/* How a word was decoded, for its output reliability */
#define BRC_MODEL_REL_HARD 0
#define BRC_MODEL_REL_SOFT 1
#define BRC_MODEL_REL_UNCORRECTABLE 2

/* Reliability table: REL_KEEP[0..3], REL_FIX[0..3], REL_SOFT_KEEP, REL_SOFT_FIX, UNC_CAP */
#define BRC_MODEL_REL_KEEP 0
#define BRC_MODEL_REL_FIX 4
#define BRC_MODEL_REL_SOFT_KEEP 8
#define BRC_MODEL_REL_SOFT_FIX 9
#define BRC_MODEL_REL_UNC_CAP 10
#define BRC_MODEL_REL_TABLE_LEN 11

/* Word rules of the reliability table. A hard-path word's rule is its class, 0 to 3. */
#define BRC_MODEL_RULE_UNCHECKED 4
#define BRC_MODEL_RULE_SOFT 5
#define BRC_MODEL_RULE_UNCORRECTABLE 6

/* Symbol arrays hold position i at index i; LLR arrays hold bit b of position i at 10*i+b. */
int brc_model_encode(int n, int k, const int *msg, int *cw);
void brc_model_metrics(int n, int thresh, const int *llr, int *hard, int *rel, int *weak,
                       int *erased);
int brc_model_syndromes(int n, int k, const int *word, int *syn);
int brc_model_hard_decode(int n, int k, const int *hard, const int *erased, int *word_out,
                          int *err_count, int *rho);
int brc_model_soft_decode(int n, int k, int eta, int thresh, const int *llr, int *word_out,
                          int *tv_index, int *err_count, int *eta_job);
int brc_model_soft_latency(int n, int k, int eta_job, int rho, int p);
int brc_model_interp_occupancy(int n, int k, int eta_job, int rho, int p);
int brc_model_interp_latency(int n, int k, int eta_job, int rho, int p);
int brc_model_out_latency(int n, int k, int out_parity);
int brc_model_corr_latency(int n, int k, int rho);
int brc_model_soft_latency_out(int n, int k, int eta_job, int rho, int p, int out_parity);
int brc_model_channel(int seed, int kind, int snr_centi_db, int burst_param, int n, int k,
                      const int *cw, int *llr);
void brc_model_combine(int n, const int *retained, const int *reread, int *sum);

/* Output reliability of every position and the margin M. Returns the word rule, or -1. */
int brc_model_reliability(int n, int k, int kind, int rho, const int *hard, const int *rel,
                          const int *erased_in, const int *erased_out, const int *word,
                          const int *table, int *rel_out, int *margin);

/* Soft-path internals for unit testbenches */
int brc_model_eta_job(int n, int k, int eta, int rho);
int brc_model_unreliable_set(int n, int k, int eta, int thresh, const int *llr, int *pos,
                             int *rank);
int brc_model_reenc_points(int n, int k, int eta, int thresh, const int *llr, int tv_index,
                           int *point_pos, int *point_y);
int brc_model_interp_vector(int n, int k, int eta, int thresh, const int *llr, int tv_index,
                            int *q0, int *q1, int *root_count);

/* Point-list interpolation: q0 and q1 hold BRC_MODEL_COEF_LEN coefficients */
int brc_model_interp_points(int count, const int *pos, const int *y, int *q0, int *q1,
                            int *wdeg, int *q1_deg, int *x_deg);
int brc_model_accept_points(int n, int count, const int *q1, int *root_count);

/* Threshold adaptation: controllers 0 to 15, event result bits */
#define BRC_MODEL_ADAPT_CHANGED 1
#define BRC_MODEL_ADAPT_BOUND 2
#define BRC_MODEL_ADAPT_COUNTED 4

/* Adaptation channel settings */
#define BRC_MODEL_ADAPT_VALLEY 0
#define BRC_MODEL_ADAPT_CLIFF 1

void brc_model_adapt_restart(int ctl, int enable, int tau, int win, int probe, int hyst,
                             int tau_min, int tau_max);
int brc_model_adapt_event(int ctl, int thresh, int fail);
void brc_model_adapt_state(int ctl, int *tau, int *dir_up, int *count, int *fails, int *last,
                           int *held, int *windows, int *probing, int *bound_seen);
int brc_model_adapt_channel(int seed, int setting, int n, int k, const int *cw, int *llr);
int brc_model_adapt_failures(int setting, int n, int k, int first_seed, int words, int thresh);

#ifdef __cplusplus
}
#endif

#endif
