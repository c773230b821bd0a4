/* Boracite-RS reference model */

#include "brc_model.h"

#include <math.h>
#include <stdint.h>
#include <string.h>

#define GF_SIZE 1024
#define GF_ORDER 1023
#define GF_POLY 0x409
#define SYM_MASK 0x3ff

#define N_MAX BRC_MODEL_N_MAX
#define PAR_MAX BRC_MODEL_PAR_MAX
#define ETA_MAX BRC_MODEL_ETA_MAX
#define SYM_BITS BRC_MODEL_SYM_BITS
#define POLY_LEN (2 * PAR_MAX + 4)

#define LLR_MIN (-16)
#define LLR_MAX 15

/* Field tables */
static int gf_exp[2 * GF_ORDER];
static int gf_log[GF_SIZE];
static int gf_ready;

static void gf_init(void)
{
    int x = 1;
    int e;

    if (gf_ready) {
        return;
    }
    for (e = 0; e < GF_ORDER; e++) {
        gf_exp[e] = x;
        gf_exp[e + GF_ORDER] = x;
        gf_log[x] = e;
        x <<= 1;
        if (x & GF_SIZE) {
            x ^= GF_POLY;
        }
    }
    gf_log[0] = 0;
    gf_ready = 1;
}

static int gf_mul(int a, int b)
{
    if (a == 0 || b == 0) {
        return 0;
    }
    return gf_exp[gf_log[a] + gf_log[b]];
}

static int gf_inv(int a)
{
    return gf_exp[GF_ORDER - gf_log[a]];
}

static int gf_div(int a, int b)
{
    if (a == 0) {
        return 0;
    }
    return gf_exp[gf_log[a] + GF_ORDER - gf_log[b]];
}

static int alpha_pow(int e)
{
    e %= GF_ORDER;
    if (e < 0) {
        e += GF_ORDER;
    }
    return gf_exp[e];
}

/* Polynomial helpers, coefficient j at index j */
static int poly_eval(const int *p, int len, int x)
{
    int acc = 0;
    int j;

    for (j = len - 1; j >= 0; j--) {
        acc = gf_mul(acc, x) ^ p[j];
    }
    return acc;
}

static int poly_degree(const int *p, int len)
{
    int j;

    for (j = len - 1; j >= 0; j--) {
        if (p[j] != 0) {
            return j;
        }
    }
    return -1;
}

static void poly_derivative(const int *p, int len, int *d)
{
    int j;

    for (j = 0; j < len; j++) {
        d[j] = 0;
    }
    for (j = 1; j < len; j += 2) {
        d[j - 1] = p[j];
    }
}

static int code_legal(int n, int k)
{
    int par = n - k;

    return n >= 1 && n <= N_MAX && k >= 1 && par >= 2 && par <= PAR_MAX && k >= par;
}

/* Generator cache */
static int gen_poly[PAR_MAX + 1];
static int gen_par;

static void build_generator(int par)
{
    int j;
    int m;
    int root;

    if (gen_par == par) {
        return;
    }
    memset(gen_poly, 0, sizeof(gen_poly));
    gen_poly[0] = 1;
    for (m = 1; m <= par; m++) {
        root = alpha_pow(m);
        for (j = m; j >= 1; j--) {
            gen_poly[j] = gen_poly[j - 1] ^ gf_mul(gen_poly[j], root);
        }
        gen_poly[0] = gf_mul(gen_poly[0], root);
    }
    gen_par = par;
}

int brc_model_encode(int n, int k, const int *msg, int *cw)
{
    int par = n - k;
    int rem[PAR_MAX];
    int feedback;
    int i;
    int j;

    gf_init();
    if (!code_legal(n, k)) {
        return -1;
    }
    build_generator(par);
    memset(rem, 0, sizeof(rem));

    /* Divide m(x) x^(n-k) by g(x), highest position first */
    for (j = k - 1; j >= 0; j--) {
        feedback = (msg[j] & SYM_MASK) ^ rem[par - 1];
        for (i = par - 1; i >= 1; i--) {
            rem[i] = rem[i - 1] ^ gf_mul(feedback, gen_poly[i]);
        }
        rem[0] = gf_mul(feedback, gen_poly[0]);
    }

    for (i = 0; i < N_MAX; i++) {
        cw[i] = 0;
    }
    for (i = 0; i < par; i++) {
        cw[i] = rem[i];
    }
    for (j = 0; j < k; j++) {
        cw[par + j] = msg[j] & SYM_MASK;
    }
    return 0;
}

static int llr_magnitude(int llr)
{
    int mag = llr < 0 ? -llr : llr;

    return mag > LLR_MAX ? LLR_MAX : mag;
}

void brc_model_metrics(int n, int thresh, const int *llr, int *hard, int *rel, int *weak,
                       int *erased)
{
    int i;
    int b;
    int mag;
    int weak_count;

    for (i = 0; i < N_MAX; i++) {
        hard[i] = 0;
        rel[i] = LLR_MAX;
        weak[i] = 0;
        erased[i] = 0;
        if (i >= n) {
            continue;
        }
        weak_count = 0;
        for (b = 0; b < SYM_BITS; b++) {
            mag = llr_magnitude(llr[SYM_BITS * i + b]);
            if (llr[SYM_BITS * i + b] < 0) {
                hard[i] |= 1 << b;
            }
            if (mag < rel[i]) {
                rel[i] = mag;
                weak[i] = b;
            }
            if (mag < thresh) {
                weak_count++;
            }
        }
        erased[i] = weak_count >= 2;
    }
}

static void compute_syndromes(int n, int par, const int *word, int *syn)
{
    int j;
    int i;
    int x;
    int acc;

    for (j = 1; j <= par; j++) {
        x = alpha_pow(j);
        acc = 0;
        for (i = n - 1; i >= 0; i--) {
            acc = gf_mul(acc, x) ^ (word[i] & SYM_MASK);
        }
        syn[j - 1] = acc;
    }
}

int brc_model_syndromes(int n, int k, const int *word, int *syn)
{
    int j;
    int zero = 1;

    gf_init();
    for (j = 0; j < PAR_MAX; j++) {
        syn[j] = 0;
    }
    if (!code_legal(n, k)) {
        return -1;
    }
    compute_syndromes(n, n - k, word, syn);
    for (j = 0; j < n - k; j++) {
        if (syn[j] != 0) {
            zero = 0;
        }
    }
    return zero;
}

/* Erasure locator prod(1 - alpha^i x) over the flagged positions */
static int erasure_locator(int n, const int *flag, int *gamma)
{
    int i;
    int j;
    int deg = 0;
    int x;

    memset(gamma, 0, sizeof(int) * POLY_LEN);
    gamma[0] = 1;
    for (i = 0; i < n; i++) {
        if (!flag[i]) {
            continue;
        }
        x = alpha_pow(i);
        deg++;
        for (j = deg; j >= 1; j--) {
            gamma[j] ^= gf_mul(gamma[j - 1], x);
        }
    }
    return deg;
}

/* Errata values at flagged roots by Forney's formula (first root alpha^1) */
static void forney(int n, int par, const int *syn, const int *locator, const int *root,
                   int *value)
{
    int omega[POLY_LEN];
    int deriv[POLY_LEN];
    int i;
    int j;
    int m;
    int xinv;

    memset(omega, 0, sizeof(omega));
    for (i = 0; i < par; i++) {
        for (j = 0; j <= i; j++) {
            omega[i] ^= gf_mul(syn[i - j], locator[j]);
        }
    }
    poly_derivative(locator, POLY_LEN, deriv);

    for (m = 0; m < n; m++) {
        value[m] = 0;
        if (!root[m]) {
            continue;
        }
        xinv = alpha_pow(-m);
        value[m] = gf_div(poly_eval(omega, par, xinv), poly_eval(deriv, POLY_LEN, xinv));
    }
}

/* Fill the flagged positions (at most n-k) so that the word becomes a codeword */
static void erasure_fill(int n, int par, const int *word, const int *flag, int *out)
{
    int syn[PAR_MAX];
    int gamma[POLY_LEN];
    int value[N_MAX];
    int i;

    compute_syndromes(n, par, word, syn);
    erasure_locator(n, flag, gamma);
    forney(n, par, syn, gamma, flag, value);
    for (i = 0; i < N_MAX; i++) {
        out[i] = i < n ? ((word[i] & SYM_MASK) ^ value[i]) : 0;
    }
}

/* Errors-and-erasures Berlekamp-Massey, erasure steps first */
static void bm_errata(int par, const int *syn, int rho, int *lambda)
{
    int prev[POLY_LEN];
    int next[POLY_LEN];
    int len = rho;
    int r;
    int j;
    int delta;
    int delta_inv;

    memcpy(prev, lambda, sizeof(prev));
    for (r = rho + 1; r <= par; r++) {
        delta = 0;
        for (j = 0; j < r && j < POLY_LEN; j++) {
            delta ^= gf_mul(lambda[j], syn[r - j - 1]);
        }

        if (delta == 0) {
            memmove(prev + 1, prev, sizeof(int) * (POLY_LEN - 1));
            prev[0] = 0;
            continue;
        }

        memcpy(next, lambda, sizeof(next));
        for (j = 1; j < POLY_LEN; j++) {
            next[j] ^= gf_mul(delta, prev[j - 1]);
        }

        if (2 * len <= r - 1 + rho) {
            delta_inv = gf_inv(delta);
            for (j = 0; j < POLY_LEN; j++) {
                prev[j] = gf_mul(lambda[j], delta_inv);
            }
            len = r + rho - len;
        } else {
            memmove(prev + 1, prev, sizeof(int) * (POLY_LEN - 1));
            prev[0] = 0;
        }
        memcpy(lambda, next, sizeof(next));
    }
}

int brc_model_hard_decode(int n, int k, const int *hard, const int *erased, int *word_out,
                          int *err_count, int *rho)
{
    int par = n - k;
    int syn[PAR_MAX];
    int err_syn[PAR_MAX];
    int lambda[POLY_LEN];
    int root[N_MAX];
    int value[N_MAX];
    int flag[N_MAX];
    int count = 0;
    int roots = 0;
    int deg;
    int zero = 1;
    int i;
    int j;

    gf_init();
    *err_count = 0;
    *rho = 0;
    for (i = 0; i < N_MAX; i++) {
        word_out[i] = i < n ? (hard[i] & SYM_MASK) : 0;
    }
    if (!code_legal(n, k)) {
        return -1;
    }

    for (i = 0; i < N_MAX; i++) {
        flag[i] = i < n && erased[i] != 0;
        count += flag[i];
    }
    *rho = count;
    if (count > par) {
        return BRC_MODEL_TOO_MANY_ERASURES;
    }

    compute_syndromes(n, par, word_out, syn);
    for (j = 0; j < par; j++) {
        if (syn[j] != 0) {
            zero = 0;
        }
    }
    if (zero) {
        return BRC_MODEL_CLEAN;
    }

    /* Locate errata */
    erasure_locator(n, flag, lambda);
    bm_errata(par, syn, count, lambda);
    deg = poly_degree(lambda, POLY_LEN);
    for (i = 0; i < n; i++) {
        root[i] = poly_eval(lambda, POLY_LEN, alpha_pow(-i)) == 0;
        roots += root[i];
    }
    if (deg < 1 || roots != deg || 2 * (deg - count) + count > par) {
        return BRC_MODEL_FAILED;
    }

    /* Check the errata pattern against the word */
    forney(n, par, syn, lambda, root, value);
    compute_syndromes(n, par, value, err_syn);
    for (j = 0; j < par; j++) {
        if (err_syn[j] != syn[j]) {
            return BRC_MODEL_FAILED;
        }
    }

    for (i = 0; i < n; i++) {
        if (value[i] != 0) {
            word_out[i] ^= value[i];
            (*err_count)++;
        }
    }
    return BRC_MODEL_CORRECTED;
}

/* Soft path */

typedef struct {
    int n;
    int k;
    int par;
    int rho;
    int eta_job;
    int hard[N_MAX];
    int second[N_MAX];
    int rel[N_MAX];
    int erased[N_MAX];
    int in_unrel[N_MAX];
    int unrel[N_MAX];
    int rank_pos[ETA_MAX];
    int phi[N_MAX];
    int vprime[N_MAX];
    int vvalue[N_MAX];
} soft_job;

int brc_model_eta_job(int n, int k, int eta, int rho)
{
    int room = n - k - rho;

    if (room < 0) {
        return 0;
    }
    return eta < room ? eta : room;
}

static int soft_legal(int n, int k, int eta)
{
    return code_legal(n, k) && eta >= 1 && eta <= ETA_MAX && eta <= n - k;
}

/* Selection order: erased first, then reliability, then lower position */
static int unrel_before(const soft_job *job, int a, int b)
{
    if (job->erased[a] != job->erased[b]) {
        return job->erased[a] > job->erased[b];
    }
    if (job->rel[a] != job->rel[b]) {
        return job->rel[a] < job->rel[b];
    }
    return a < b;
}

static void soft_prepare(soft_job *job, int n, int k, int eta, int thresh, const int *llr)
{
    int weak[N_MAX];
    int order[N_MAX];
    int flag[N_MAX];
    int i;
    int j;
    int m;
    int key;
    int ranked = 0;
    int x;

    memset(job, 0, sizeof(*job));
    job->n = n;
    job->k = k;
    job->par = n - k;

    /* Metrics and second-likeliest symbols */
    brc_model_metrics(n, thresh, llr, job->hard, job->rel, weak, job->erased);
    for (i = 0; i < n; i++) {
        job->second[i] = job->hard[i] ^ (1 << weak[i]);
        job->rho += job->erased[i];
    }
    job->eta_job = brc_model_eta_job(n, k, eta, job->rho);

    /* Sort positions into selection order */
    for (i = 0; i < n; i++) {
        key = i;
        for (j = i; j > 0 && unrel_before(job, key, order[j - 1]); j--) {
            order[j] = order[j - 1];
        }
        order[j] = key;
    }
    for (j = 0; j < job->par; j++) {
        job->unrel[j] = order[j];
        job->in_unrel[order[j]] = 1;
    }
    for (j = 0; j < job->par && ranked < job->eta_job; j++) {
        if (!job->erased[order[j]]) {
            job->rank_pos[ranked++] = order[j];
        }
    }

    /* Re-encode over the reliable set */
    for (i = 0; i < N_MAX; i++) {
        flag[i] = i < n && job->in_unrel[i];
    }
    erasure_fill(n, job->par, job->hard, flag, job->phi);

    /* V'(alpha^i) on the unreliable set, V(alpha^i) elsewhere */
    for (i = 0; i < n; i++) {
        x = alpha_pow(i);
        job->vprime[i] = 1;
        job->vvalue[i] = 1;
        for (m = 0; m < job->par; m++) {
            if (job->unrel[m] != i) {
                job->vprime[i] = gf_mul(job->vprime[i], x ^ alpha_pow(job->unrel[m]));
            }
            job->vvalue[i] = gf_mul(job->vvalue[i], x ^ alpha_pow(job->unrel[m]));
        }
    }
}

static void test_vector(const soft_job *job, int index, int *tv)
{
    int mask = index ^ (index >> 1);
    int j;

    memcpy(tv, job->hard, sizeof(int) * N_MAX);
    for (j = 0; j < job->eta_job; j++) {
        if ((mask >> j) & 1) {
            tv[job->rank_pos[j]] = job->second[job->rank_pos[j]];
        }
    }
}

/* Interpolation points of the non-erased unreliable positions, in selection order */
static int soft_points(const soft_job *job, const int *tv, int *pos, int *px, int *py)
{
    int count = 0;
    int j;
    int i;

    for (j = 0; j < job->par; j++) {
        i = job->unrel[j];
        if (job->erased[i]) {
            continue;
        }
        pos[count] = i;
        px[count] = alpha_pow(i);
        py[count] = gf_mul(gf_mul(tv[i] ^ job->phi[i], alpha_pow(i)), job->vprime[i]);
        count++;
    }
    return count;
}

/*
 * Forward interpolation with (1, -1) weighted degree. Ties in weighted degree go to the
 * polynomial led by y, both for the pivot and for the result, so the result is unique up to
 * a scale factor. With the other tie rule an odd point count often leaves a constant q1,
 * which passes selection for a vector that does not decode.
 */
static int interpolate_pair(int count, const int *px, const int *py,
                            int poly[2][2][POLY_LEN], int *wdeg)
{
    int disc[2];
    int pivot;
    int other;
    int t;
    int h;
    int j;
    int a;
    int shifted;

    memset(poly, 0, sizeof(int) * 2 * 2 * POLY_LEN);
    poly[0][0][0] = 1;
    poly[1][1][0] = 1;
    wdeg[0] = 0;
    wdeg[1] = -1;

    for (t = 0; t < count; t++) {
        a = px[t];
        for (j = 0; j < 2; j++) {
            disc[j] = poly_eval(poly[j][0], POLY_LEN, a) ^
                      gf_mul(py[t], poly_eval(poly[j][1], POLY_LEN, a));
        }

        /* Pick the pivot */
        pivot = -1;
        for (j = 1; j >= 0; j--) {
            if (disc[j] != 0 && (pivot < 0 || wdeg[j] < wdeg[pivot])) {
                pivot = j;
            }
        }
        if (pivot < 0) {
            continue;
        }
        other = 1 - pivot;

        /* Clear the other discrepancy */
        if (disc[other] != 0) {
            for (h = 0; h < 2; h++) {
                for (j = 0; j < POLY_LEN; j++) {
                    poly[other][h][j] = gf_mul(disc[pivot], poly[other][h][j]) ^
                                        gf_mul(disc[other], poly[pivot][h][j]);
                }
            }
        }

        /* Multiply the pivot by (x - a) */
        for (h = 0; h < 2; h++) {
            for (j = POLY_LEN - 1; j >= 0; j--) {
                shifted = j > 0 ? poly[pivot][h][j - 1] : 0;
                poly[pivot][h][j] = shifted ^ gf_mul(a, poly[pivot][h][j]);
            }
        }
        wdeg[pivot]++;
    }

    return wdeg[1] <= wdeg[0] ? 1 : 0;
}

static void interpolate(int count, const int *px, const int *py, int *q0, int *q1)
{
    int poly[2][2][POLY_LEN];
    int wdeg[2];
    int j;

    j = interpolate_pair(count, px, py, poly, wdeg);
    memcpy(q0, poly[j][0], sizeof(int) * POLY_LEN);
    memcpy(q1, poly[j][1], sizeof(int) * POLY_LEN);
}

static int count_roots(int n, const int *q, int limit)
{
    int roots = 0;
    int i;

    for (i = 0; i < n; i++) {
        if (poly_eval(q, POLY_LEN, alpha_pow(i)) == 0) {
            roots++;
            if (roots > limit) {
                break;
            }
        }
    }
    return roots;
}

/* Polynomial selection: returns 1 when the vector passes */
static int soft_vector(const soft_job *job, int index, int *tv, int *q0, int *q1, int *roots)
{
    int pos[PAR_MAX];
    int px[PAR_MAX];
    int py[PAR_MAX];
    int count;
    int deg;

    test_vector(job, index, tv);
    count = soft_points(job, tv, pos, px, py);
    interpolate(count, px, py, q0, q1);
    deg = poly_degree(q1, POLY_LEN);
    *roots = 0;
    if (deg < 0 || deg > count / 2) {
        return 0;
    }
    *roots = count_roots(job->n, q1, deg);
    return *roots == deg;
}

/* Error values in the reliable set, then erasure decoding of the unreliable set */
static int soft_correct(const soft_job *job, const int *tv, const int *q0, const int *q1,
                        int *word)
{
    int deriv[POLY_LEN];
    int fixed[N_MAX];
    int syn[PAR_MAX];
    int i;
    int j;
    int x;
    int value;
    int distance = 0;
    int limit = (job->par - job->rho) / 2;

    poly_derivative(q1, POLY_LEN, deriv);
    memcpy(fixed, job->hard, sizeof(fixed));
    for (i = 0; i < job->n; i++) {
        if (job->in_unrel[i]) {
            continue;
        }
        x = alpha_pow(i);
        if (poly_eval(q1, POLY_LEN, x) != 0) {
            continue;
        }
        value = gf_div(gf_mul(alpha_pow(-i), poly_eval(q0, POLY_LEN, x)),
                       gf_mul(poly_eval(deriv, POLY_LEN, x), job->vvalue[i]));
        fixed[i] ^= value;
    }
    erasure_fill(job->n, job->par, fixed, job->in_unrel, word);

    compute_syndromes(job->n, job->par, word, syn);
    for (j = 0; j < job->par; j++) {
        if (syn[j] != 0) {
            return 0;
        }
    }
    for (i = 0; i < job->n; i++) {
        if (!job->erased[i] && word[i] != tv[i]) {
            distance++;
        }
    }
    return distance <= limit;
}

int brc_model_soft_decode(int n, int k, int eta, int thresh, const int *llr, int *word_out,
                          int *tv_index, int *err_count, int *eta_job)
{
    static soft_job job;
    int tv[N_MAX];
    int word[N_MAX];
    int q0[POLY_LEN];
    int q1[POLY_LEN];
    int roots;
    int index;
    int vectors;
    int ok;
    int i;

    gf_init();
    *tv_index = -1;
    *err_count = 0;
    *eta_job = 0;
    for (i = 0; i < N_MAX; i++) {
        word_out[i] = 0;
    }
    if (!soft_legal(n, k, eta)) {
        return -1;
    }

    soft_prepare(&job, n, k, eta, thresh, llr);
    memcpy(word_out, job.hard, sizeof(int) * N_MAX);
    *eta_job = job.eta_job;
    if (job.rho > job.par) {
        return 0;
    }

    /* Lowest passing index wins */
    vectors = 1 << job.eta_job;
    for (index = 0; index < vectors; index++) {
        if (soft_vector(&job, index, tv, q0, q1, &roots)) {
            break;
        }
    }
    if (index == vectors) {
        return 0;
    }

    ok = soft_correct(&job, tv, q0, q1, word);
    if (!ok) {
        return 0;
    }
    *tv_index = index;
    for (i = 0; i < n; i++) {
        if (word[i] != job.hard[i]) {
            (*err_count)++;
        }
        word_out[i] = word[i];
    }
    return 1;
}

int brc_model_unreliable_set(int n, int k, int eta, int thresh, const int *llr, int *pos,
                             int *rank)
{
    static soft_job job;
    int j;
    int r;

    gf_init();
    for (j = 0; j < PAR_MAX; j++) {
        pos[j] = -1;
        rank[j] = -1;
    }
    if (!soft_legal(n, k, eta)) {
        return -1;
    }
    soft_prepare(&job, n, k, eta, thresh, llr);
    for (j = 0; j < job.par; j++) {
        pos[j] = job.unrel[j];
        for (r = 0; r < job.eta_job; r++) {
            if (job.rank_pos[r] == pos[j]) {
                rank[j] = r;
            }
        }
    }
    return job.par;
}

int brc_model_reenc_points(int n, int k, int eta, int thresh, const int *llr, int tv_index,
                           int *point_pos, int *point_y)
{
    static soft_job job;
    int tv[N_MAX];
    int px[PAR_MAX];
    int count;
    int j;

    gf_init();
    for (j = 0; j < PAR_MAX; j++) {
        point_pos[j] = -1;
        point_y[j] = 0;
    }
    if (!soft_legal(n, k, eta)) {
        return -1;
    }
    soft_prepare(&job, n, k, eta, thresh, llr);
    if (job.rho > job.par || tv_index < 0 || tv_index >= (1 << job.eta_job)) {
        return -1;
    }
    test_vector(&job, tv_index, tv);
    count = soft_points(&job, tv, point_pos, px, point_y);
    return count;
}

/* Scale q0 and q1 so that the leading coefficient of the chosen pair is one */
static void normalize_pair(int *q0, int *q1)
{
    int d0 = poly_degree(q0, POLY_LEN);
    int d1 = poly_degree(q1, POLY_LEN);
    int lead;
    int scale;
    int j;

    if (d0 < 0 && d1 < 0) {
        return;
    }
    lead = d0 >= d1 ? q0[d0] : q1[d1];
    scale = gf_inv(lead);
    for (j = 0; j < POLY_LEN; j++) {
        q0[j] = gf_mul(q0[j], scale);
        q1[j] = gf_mul(q1[j], scale);
    }
}

int brc_model_interp_vector(int n, int k, int eta, int thresh, const int *llr, int tv_index,
                            int *q0, int *q1, int *root_count)
{
    static soft_job job;
    int tv[N_MAX];
    int poly0[POLY_LEN];
    int poly1[POLY_LEN];
    int pass;
    int j;

    gf_init();
    *root_count = 0;
    for (j = 0; j <= PAR_MAX; j++) {
        q0[j] = 0;
        q1[j] = 0;
    }
    if (!soft_legal(n, k, eta)) {
        return -1;
    }
    soft_prepare(&job, n, k, eta, thresh, llr);
    if (job.rho > job.par || tv_index < 0 || tv_index >= (1 << job.eta_job)) {
        return -1;
    }
    pass = soft_vector(&job, tv_index, tv, poly0, poly1, root_count);
    if (poly_degree(poly1, POLY_LEN) >= 0 && *root_count == 0) {
        *root_count = count_roots(n, poly1, n);
    }
    normalize_pair(poly0, poly1);
    for (j = 0; j <= PAR_MAX; j++) {
        q0[j] = poly0[j];
        q1[j] = poly1[j];
    }
    return pass;
}

/* From-scratch interpolation of an arbitrary point list, for the interpolator testbench */
int brc_model_interp_points(int count, const int *pos, const int *y, int *q0, int *q1,
                            int *wdeg, int *q1_deg, int *x_deg)
{
    int poly[2][2][POLY_LEN];
    int px[PAR_MAX];
    int py[PAR_MAX];
    int best;
    int d0;
    int d1;
    int j;

    gf_init();
    for (j = 0; j < BRC_MODEL_COEF_LEN; j++) {
        q0[j] = 0;
        q1[j] = 0;
    }
    for (j = 0; j < 2; j++) {
        wdeg[j] = 0;
        q1_deg[j] = -1;
        x_deg[j] = -1;
    }
    if (count < 0 || count > PAR_MAX) {
        return -1;
    }
    for (j = 0; j < count; j++) {
        if (pos[j] < 0 || pos[j] >= N_MAX) {
            return -1;
        }
        px[j] = alpha_pow(pos[j]);
        py[j] = y[j] & SYM_MASK;
    }

    best = interpolate_pair(count, px, py, poly, wdeg);
    for (j = 0; j < 2; j++) {
        d0 = poly_degree(poly[j][0], POLY_LEN);
        d1 = poly_degree(poly[j][1], POLY_LEN);
        q1_deg[j] = d1;
        x_deg[j] = d0 > d1 ? d0 : d1;
    }

    /* Both polynomials stay below x^(N + 2), so the copy loses nothing */
    normalize_pair(poly[best][0], poly[best][1]);
    for (j = 0; j < BRC_MODEL_COEF_LEN; j++) {
        q0[j] = poly[best][0][j];
        q1[j] = poly[best][1][j];
    }
    return best;
}

int brc_model_accept_points(int n, int count, const int *q1, int *root_count)
{
    int poly[POLY_LEN];
    int deg;
    int j;

    gf_init();
    *root_count = 0;
    if (n < 1 || n > N_MAX || count < 0 || count > PAR_MAX) {
        return -1;
    }
    memset(poly, 0, sizeof(poly));
    for (j = 0; j < BRC_MODEL_COEF_LEN; j++) {
        poly[j] = q1[j] & SYM_MASK;
    }
    deg = poly_degree(poly, POLY_LEN);
    if (deg < 0) {
        return 0;
    }
    *root_count = count_roots(n, poly, n);
    return deg <= count / 2 && *root_count == deg;
}

/* Soft-path latency bound, cycles from the last input beat to the last output beat */
#define LAT_SELECT_EXTRA 24
#define LAT_REENC 1000
#define LAT_INTERP_STAGES 4
#define LAT_INTERP_START 31
#define LAT_PSEL_LANES 18
#define LAT_PSEL_DRAIN 16
#define LAT_CORR_BANK 16
#define LAT_CORR_SEARCH 10
#define LAT_CORR_FOLD_START 18
#define LAT_CORR_TWO_BANKS 34
#define LAT_CORR_RESULT 6
#define LAT_COMMIT_EXTRA 16
#define LAT_OUT_EXTRA 8

static int ceil_div(int a, int b)
{
    return (a + b - 1) / b;
}

/* Corrector bound T_corr, from the start in brc_corr to the end of the commit */
int brc_model_corr_latency(int n, int k, int rho)
{
    int par = n - k;
    int groups;
    int search;
    int banks;
    int evaluator;
    int forney;

    if (!code_legal(n, k) || rho < 0 || rho > par) {
        return -1;
    }
    groups = ceil_div(par, LAT_CORR_BANK);

    /* Record rows and search, or the folds of the loaded rows */
    search = n + par + LAT_CORR_SEARCH;
    if (groups * par + LAT_CORR_FOLD_START > search) {
        search = groups * par + LAT_CORR_FOLD_START;
    }

    /* Correction banks, evaluator and Forney rounds */
    banks = (par - rho >= LAT_CORR_TWO_BANKS) ? 2 : 1;
    evaluator = par + 1 + 17 * (groups - 1) + 8 * (groups - 1) * (groups - 2);
    forney = groups * (par + (par - 1) / 2 + 3) + (par - 1) % LAT_CORR_BANK + 2;

    /* Last check fold, result, grant and commit */
    return search + banks * par + evaluator + forney + par + LAT_CORR_RESULT + ceil_div(n, 4) +
           LAT_COMMIT_EXTRA;
}

/* Interpolator occupancy I, from the start of the job to the end of its last iteration */
int brc_model_interp_occupancy(int n, int k, int eta_job, int rho, int p)
{
    int par = n - k;
    int points = par - rho;
    int group;
    int root_pace;
    int step;
    int first;

    if (!code_legal(n, k) || eta_job < 0 || eta_job > ETA_MAX || rho < 0 || rho > par ||
        p < 1) {
        return -1;
    }

    /* First vector from scratch, then one backward-forward step per further index */
    group = (1 << eta_job) / p;
    if (group < 1) {
        group = 1;
    }
    root_pace = ceil_div(n, LAT_PSEL_LANES);
    step = ceil_div(points + 2, 2) + LAT_INTERP_STAGES;
    first = (points + 2) * (points + 2) / 4 + LAT_INTERP_STAGES * points + LAT_INTERP_START;
    return first + (group - 1) * (root_pace > step ? root_pace : step);
}

/* Interpolation bound T_int, with the last root count and the decision */
int brc_model_interp_latency(int n, int k, int eta_job, int rho, int p)
{
    int occupancy = brc_model_interp_occupancy(n, k, eta_job, rho, p);

    if (occupancy < 0) {
        return -1;
    }
    return occupancy + ceil_div(n, LAT_PSEL_LANES) + LAT_PSEL_DRAIN;
}

/* Output term T_out, the last released beat */
int brc_model_out_latency(int n, int k, int out_parity)
{
    if (!code_legal(n, k)) {
        return -1;
    }
    return ceil_div(out_parity ? n : k, 4) + LAT_OUT_EXTRA;
}

int brc_model_soft_latency_out(int n, int k, int eta_job, int rho, int p, int out_parity)
{
    int par = n - k;
    int select;
    int interp;
    int corr;
    int out;

    interp = brc_model_interp_latency(n, k, eta_job, rho, p);
    if (interp < 0) {
        return -1;
    }
    select = par + ceil_div(n, 8) + ceil_div(n, 4) + LAT_SELECT_EXTRA;
    corr = brc_model_corr_latency(n, k, rho);
    out = brc_model_out_latency(n, k, out_parity);
    return select + LAT_REENC + interp + corr + out;
}

int brc_model_soft_latency(int n, int k, int eta_job, int rho, int p)
{
    return brc_model_soft_latency_out(n, k, eta_job, rho, p, 0);
}

/* Channel */

#define CHANNEL_SCALE 6.0
#define BURST_MEAN_BITS 16.0
#define ISI_MAIN 0.3
#define ISI_POST (-0.8)

typedef struct {
    uint64_t s[4];
} rng_state;

static uint64_t splitmix64(uint64_t *x)
{
    uint64_t z;

    *x += 0x9e3779b97f4a7c15ULL;
    z = *x;
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
    return z ^ (z >> 31);
}

static uint64_t rotl64(uint64_t x, int r)
{
    return (x << r) | (x >> (64 - r));
}

static uint64_t rng_next(rng_state *rng)
{
    uint64_t result = rotl64(rng->s[1] * 5, 7) * 9;
    uint64_t t = rng->s[1] << 17;

    rng->s[2] ^= rng->s[0];
    rng->s[3] ^= rng->s[1];
    rng->s[1] ^= rng->s[2];
    rng->s[0] ^= rng->s[3];
    rng->s[2] ^= t;
    rng->s[3] = rotl64(rng->s[3], 45);
    return result;
}

static void rng_seed(rng_state *rng, int seed)
{
    uint64_t x = (uint64_t)(uint32_t)seed;
    int j;

    for (j = 0; j < 4; j++) {
        rng->s[j] = splitmix64(&x);
    }
}

/* Uniform on (0, 1) */
static double rng_uniform(rng_state *rng)
{
    return ((double)(rng_next(rng) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double rng_gauss(rng_state *rng)
{
    double u1 = rng_uniform(rng);
    double u2 = rng_uniform(rng);

    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

static int rng_poisson(rng_state *rng, double mean)
{
    double limit = exp(-mean);
    double prod = rng_uniform(rng);
    int count = 0;

    while (prod > limit && count < 64) {
        count++;
        prod *= rng_uniform(rng);
    }
    return count;
}

static int quantize_llr(double value)
{
    double scaled = floor(value * CHANNEL_SCALE + 0.5);

    if (scaled < LLR_MIN) {
        return LLR_MIN;
    }
    if (scaled > LLR_MAX) {
        return LLR_MAX;
    }
    return (int)scaled;
}

int brc_model_channel(int seed, int kind, int snr_centi_db, int burst_param, int n, int k,
                      const int *cw, int *llr)
{
    static double sample[BRC_MODEL_LLR_LEN];
    static int isi[BRC_MODEL_LLR_LEN];
    rng_state rng;
    double ebn0;
    double sigma;
    double sign;
    double previous;
    int bits = n * SYM_BITS;
    int bursts;
    int start;
    int length;
    int errors = 0;
    int hard;
    int t;
    int i;
    int b;
    int m;

    for (t = 0; t < BRC_MODEL_LLR_LEN; t++) {
        llr[t] = LLR_MAX;
    }
    if (!code_legal(n, k) || (kind != BRC_MODEL_CHANNEL_AWGN && kind != BRC_MODEL_CHANNEL_BURST)) {
        return -1;
    }
    rng_seed(&rng, seed);
    ebn0 = pow(10.0, snr_centi_db / 1000.0);
    sigma = sqrt(1.0 / (2.0 * ((double)k / n) * ebn0));

    /* Transmit in wire order: highest position first, bit 0 first */
    for (t = 0; t < bits; t++) {
        i = n - 1 - t / SYM_BITS;
        b = t % SYM_BITS;
        sample[t] = ((cw[i] >> b) & 1) ? -1.0 : 1.0;
        isi[t] = 0;
    }

    /* Mark burst spans */
    if (kind == BRC_MODEL_CHANNEL_BURST) {
        bursts = rng_poisson(&rng, burst_param / 100.0);
        for (m = 0; m < bursts; m++) {
            start = (int)(rng_uniform(&rng) * bits);
            length = 1 + (int)floor(log(rng_uniform(&rng)) / log(1.0 - 1.0 / BURST_MEAN_BITS));
            for (t = start; t < start + length && t < bits; t++) {
                isi[t] = 1;
            }
        }
    }

    /* Add interference and noise, then quantize */
    previous = 1.0;
    for (t = 0; t < bits; t++) {
        sign = sample[t];
        i = n - 1 - t / SYM_BITS;
        b = t % SYM_BITS;
        if (isi[t]) {
            llr[SYM_BITS * i + b] =
                quantize_llr(ISI_MAIN * sign + ISI_POST * previous + sigma * rng_gauss(&rng));
        } else {
            llr[SYM_BITS * i + b] = quantize_llr(sign + sigma * rng_gauss(&rng));
        }
        previous = sign;
    }

    for (i = 0; i < n; i++) {
        hard = 0;
        for (b = 0; b < SYM_BITS; b++) {
            if (llr[SYM_BITS * i + b] < 0) {
                hard |= 1 << b;
            }
        }
        if (hard != (cw[i] & SYM_MASK)) {
            errors++;
        }
    }
    return errors;
}

/* Combining: a retained word and its re-read, added bit by bit with saturation */
void brc_model_combine(int n, const int *retained, const int *reread, int *sum)
{
    int sum_bits = n * SYM_BITS;
    int value;
    int t;

    for (t = 0; t < BRC_MODEL_LLR_LEN; t++) {
        if (t >= sum_bits) {
            sum[t] = 0;
            continue;
        }
        value = retained[t] + reread[t];
        if (value < LLR_MIN) {
            value = LLR_MIN;
        }
        if (value > LLR_MAX) {
            value = LLR_MAX;
        }
        sum[t] = value;
    }
}

/* Output reliability */

#define REL_MAX 15
#define REL_CLASS_MAX 3

static int rel_table_legal(const int *table)
{
    int j;

    for (j = 0; j < BRC_MODEL_REL_TABLE_LEN; j++) {
        if (table[j] < 0 || table[j] > REL_MAX) {
            return 0;
        }
    }
    return 1;
}

int brc_model_reliability(int n, int k, int kind, int rho, const int *hard, const int *rel,
                          const int *erased_in, const int *erased_out, const int *word,
                          const int *table, int *rel_out, int *margin)
{
    int par = n - k;
    int errors = 0;
    int rule;
    int changed;
    int channel;
    int i;

    for (i = 0; i < N_MAX; i++) {
        rel_out[i] = 0;
    }
    *margin = 0;
    if (n < 1 || n > N_MAX || rho < 0 || !rel_table_legal(table)) {
        return -1;
    }
    if (kind != BRC_MODEL_REL_UNCORRECTABLE && !code_legal(n, k)) {
        return -1;
    }

    /* Word rule, with the margin of a hard-path word */
    switch (kind) {
    case BRC_MODEL_REL_HARD:
        if (rho > par) {
            return -1;
        }
        for (i = 0; i < n; i++) {
            if (!erased_in[i] && (word[i] & SYM_MASK) != (hard[i] & SYM_MASK)) {
                errors++;
            }
        }
        *margin = par - rho - 2 * errors;
        if (*margin < 0) {
            *margin = 0;
            return -1;
        }
        if (rho == par && errors == 0) {
            rule = BRC_MODEL_RULE_UNCHECKED;
        } else {
            rule = (*margin / 2 > REL_CLASS_MAX) ? REL_CLASS_MAX : *margin / 2;
        }
        break;
    case BRC_MODEL_REL_SOFT:
        rule = BRC_MODEL_RULE_SOFT;
        break;
    case BRC_MODEL_REL_UNCORRECTABLE:
        rule = BRC_MODEL_RULE_UNCORRECTABLE;
        break;
    default:
        return -1;
    }

    /* Symbols erased on the output carry 0 whatever the word */
    for (i = 0; i < n; i++) {
        if (erased_out[i]) {
            continue;
        }
        changed = (word[i] & SYM_MASK) != (hard[i] & SYM_MASK);
        channel = rel[i] < table[BRC_MODEL_REL_UNC_CAP] ? rel[i] : table[BRC_MODEL_REL_UNC_CAP];
        switch (rule) {
        case BRC_MODEL_RULE_SOFT:
            rel_out[i] = table[changed ? BRC_MODEL_REL_SOFT_FIX : BRC_MODEL_REL_SOFT_KEEP];
            break;
        case BRC_MODEL_RULE_UNCHECKED:
        case BRC_MODEL_RULE_UNCORRECTABLE:
            rel_out[i] = channel;
            break;
        default:
            rel_out[i] = table[(changed ? BRC_MODEL_REL_FIX : BRC_MODEL_REL_KEEP) + rule];
            break;
        }
    }
    return rule;
}

/* Threshold adaptation controllers */

#define ADAPT_CTLS 16
#define ADAPT_TAU_RESET 2

typedef struct {
    int enable;
    int win;
    int probe;
    int hyst;
    int tau_min;
    int tau_max;
    int tau;
    int dir_up;
    int count;
    int fails;
    int last;
    int held;
    int windows;
    int probing;
    int bound_seen;
} adapt_ctl;

static adapt_ctl adapt_table[ADAPT_CTLS];
static int adapt_ready;

static void adapt_set(adapt_ctl *ctl, int enable, int tau, int win, int probe, int hyst,
                      int tau_min, int tau_max)
{
    ctl->enable = enable != 0;
    ctl->win = win;
    ctl->probe = probe;
    ctl->hyst = hyst;
    ctl->tau_min = tau_min;
    ctl->tau_max = tau_max;
    ctl->tau = tau;
    ctl->dir_up = tau != tau_max;
    ctl->count = 0;
    ctl->fails = 0;
    ctl->last = 0;
    ctl->held = 0;
    ctl->windows = 0;
    ctl->probing = 0;
    ctl->bound_seen = 0;
}

/* Controllers start as after a reset: threshold 2, adaptation off, reset fields */
static adapt_ctl *adapt_lookup(int ctl)
{
    int c;

    if (!adapt_ready) {
        for (c = 0; c < ADAPT_CTLS; c++) {
            adapt_set(&adapt_table[c], 0, ADAPT_TAU_RESET, 6, 2, 2, 0, 15);
        }
        adapt_ready = 1;
    }
    if (ctl < 0 || ctl >= ADAPT_CTLS) {
        return 0;
    }
    return &adapt_table[ctl];
}

void brc_model_adapt_restart(int ctl, int enable, int tau, int win, int probe, int hyst,
                             int tau_min, int tau_max)
{
    adapt_ctl *c = adapt_lookup(ctl);

    if (c) {
        adapt_set(c, enable, tau, win, probe, hyst, tau_min, tau_max);
    }
}

/* Raise the bound interrupt once per restart */
static int adapt_bound(adapt_ctl *c)
{
    if (c->bound_seen) {
        return 0;
    }
    c->bound_seen = 1;
    return BRC_MODEL_ADAPT_BOUND;
}

/* Move tau one step in the current direction */
static int adapt_step(adapt_ctl *c)
{
    c->tau += c->dir_up ? 1 : -1;
    if (c->tau == c->tau_min || c->tau == c->tau_max) {
        return adapt_bound(c);
    }
    return 0;
}

static int adapt_window_end(adapt_ctl *c, int f)
{
    int result = 0;
    int bound;

    /* Judge a probe step */
    if (c->probing) {
        if (f + c->hyst < c->held) {
            c->held = f;
        } else {
            c->dir_up = !c->dir_up;
            result |= BRC_MODEL_ADAPT_CHANGED | adapt_step(c);
        }
        c->probing = 0;
        c->windows = 0;
        return result;
    }

    /* Held window, probing every 2^PROBE of them when there were failures */
    c->held = f;
    c->windows++;
    if (c->windows < (1 << c->probe)) {
        return 0;
    }
    c->windows = 0;
    if (f == 0) {
        return 0;
    }
    bound = c->dir_up ? c->tau_max : c->tau_min;
    if (c->tau == bound) {
        c->dir_up = !c->dir_up;
        return adapt_bound(c);
    }
    c->probing = 1;
    return BRC_MODEL_ADAPT_CHANGED | adapt_step(c);
}

int brc_model_adapt_event(int ctl, int thresh, int fail)
{
    adapt_ctl *c = adapt_lookup(ctl);
    int f;

    if (!c) {
        return -1;
    }
    if (!c->enable || thresh != c->tau) {
        return 0;
    }

    /* Count the word, then close the window when it is full */
    c->count++;
    c->fails += fail != 0;
    if (c->count < (1 << c->win)) {
        return BRC_MODEL_ADAPT_COUNTED;
    }
    f = c->fails;
    c->last = f;
    c->count = 0;
    c->fails = 0;
    return BRC_MODEL_ADAPT_COUNTED | adapt_window_end(c, f);
}

void brc_model_adapt_state(int ctl, int *tau, int *dir_up, int *count, int *fails, int *last,
                           int *held, int *windows, int *probing, int *bound_seen)
{
    adapt_ctl *c = adapt_lookup(ctl);
    adapt_ctl none;

    if (!c) {
        memset(&none, 0, sizeof(none));
        none.tau = -1;
        c = &none;
    }
    *tau = c->tau;
    *dir_up = c->dir_up;
    *count = c->count;
    *fails = c->fails;
    *last = c->last;
    *held = c->held;
    *windows = c->windows;
    *probing = c->probing;
    *bound_seen = c->bound_seen;
}

/* Adaptation channel */

#define ADAPT_STRONG_MIN 10
#define ADAPT_STRONG_SPAN 6
#define ADAPT_HI_NONE 10
#define ADAPT_SPAN 11
#define ADAPT_MARGIN 4

/*
 * Each word passes the hard decoder exactly for thresholds in [lo, hi], or never
 * (floor). Weights are per mille: the floor's share of all words, then lo and hi
 * over the words that can pass.
 */
typedef struct {
    int floor;
    int lo[ADAPT_SPAN];
    int hi[ADAPT_SPAN];
} adapt_setting;

static const adapt_setting adapt_settings[2] = {
    /* Valley, best threshold 4 */
    {30,
     {400, 150, 150, 150, 150, 0, 0, 0, 0, 0, 0},
     {0, 0, 0, 0, 150, 150, 150, 150, 150, 150, 100}},
    /* Flat region up to 4 with a cliff at 6 */
    {16,
     {1000, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
     {0, 0, 0, 0, 32, 587, 250, 131, 0, 0, 0}},
};

static int rng_below(rng_state *rng, int limit)
{
    int value;

    if (limit <= 0) {
        return 0;
    }
    value = (int)(rng_uniform(rng) * limit);
    return value < limit ? value : limit - 1;
}

static int rng_weighted(rng_state *rng, const int *weight, int count)
{
    int pick = rng_below(rng, 1000);
    int i;

    for (i = 0; i < count - 1; i++) {
        if (pick < weight[i]) {
            return i;
        }
        pick -= weight[i];
    }
    return count - 1;
}

/* Bit b of a symbol with value bit c: positive LLR for 0, wrong flips the sign */
static int adapt_llr(int c, int magnitude, int wrong)
{
    int one = c ^ wrong;

    return one ? -magnitude : magnitude;
}

/* Place count symbols of one kind on the next free positions */
static int adapt_place(rng_state *rng, int n, int *order, int *used, int count, int *kind_of,
                       int kind, int *magnitude_of, int magnitude_lo, int magnitude_span)
{
    int j;
    int pick;
    int swap;

    for (j = 0; j < count && *used < n; j++) {
        pick = *used + rng_below(rng, n - *used);
        swap = order[*used];
        order[*used] = order[pick];
        order[pick] = swap;
        kind_of[order[*used]] = kind;
        magnitude_of[order[*used]] = magnitude_lo + rng_below(rng, magnitude_span);
        (*used)++;
    }
    return j;
}

enum { SYM_CLEAN, SYM_STRONG_ERROR, SYM_FADE, SYM_WEAK };

int brc_model_adapt_channel(int seed, int setting, int n, int k, const int *cw, int *llr)
{
    const adapt_setting *set;
    rng_state rng;
    int order[N_MAX];
    int kind_of[N_MAX];
    int magnitude_of[N_MAX];
    int par = n - k;
    int used = 0;
    int errors = 0;
    int strong;
    int budget;
    int fades;
    int at_edge;
    int weak;
    int lo;
    int hi;
    int i;
    int b;
    int b1;
    int b2;
    int c;

    for (i = 0; i < BRC_MODEL_LLR_LEN; i++) {
        llr[i] = LLR_MAX;
    }
    if (!code_legal(n, k) || setting < 0 || setting > 1) {
        return -1;
    }
    set = &adapt_settings[setting];
    rng_seed(&rng, seed);
    for (i = 0; i < n; i++) {
        order[i] = i;
        kind_of[i] = SYM_CLEAN;
        magnitude_of[i] = 0;
    }

    /* Floor words carry more strong errors than the code corrects */
    if (rng_below(&rng, 1000) < set->floor) {
        adapt_place(&rng, n, order, &used, par / 2 + 1 + rng_below(&rng, 3), kind_of,
                    SYM_STRONG_ERROR, magnitude_of, 0, 1);
    } else {
        lo = rng_weighted(&rng, set->lo, ADAPT_SPAN);
        hi = rng_weighted(&rng, set->hi, ADAPT_SPAN);
        strong = adapt_place(&rng, n, order, &used, rng_below(&rng, par / 8 + 1), kind_of,
                             SYM_STRONG_ERROR, magnitude_of, 0, 1);
        budget = par - 2 * strong;

        /*
         * Fades: erased from lo on, too many errors below it. The margin of four
         * keeps a failing word several errors past the radius, where the decoder
         * practically never miscorrects.
         */
        if (lo > 0) {
            fades = (budget + 2) / 2 + rng_below(&rng, budget - (budget + 2) / 2 + 1);
            at_edge = budget - fades + 1 + ADAPT_MARGIN + rng_below(&rng, 3);
            at_edge = at_edge > fades ? fades : at_edge;
            if (lo == 1) {
                at_edge = fades;
            }
            adapt_place(&rng, n, order, &used, at_edge, kind_of, SYM_FADE, magnitude_of, lo - 1,
                        1);
            adapt_place(&rng, n, order, &used, fades - at_edge, kind_of, SYM_FADE, magnitude_of,
                        0, lo - 1);
        } else {
            fades = rng_below(&rng, budget / 2 + 1);
            adapt_place(&rng, n, order, &used, fades, kind_of, SYM_FADE, magnitude_of, 0, 4);
        }

        /* Weak correct symbols: more erasures than parity above hi */
        if (hi < ADAPT_HI_NONE) {
            weak = par - fades + 1 + rng_below(&rng, 3);
            adapt_place(&rng, n, order, &used, weak, kind_of, SYM_WEAK, magnitude_of, hi, 1);
            adapt_place(&rng, n, order, &used, rng_below(&rng, 4), kind_of, SYM_WEAK,
                        magnitude_of, hi + 1, ADAPT_HI_NONE - hi - 1);
        }
    }

    /* Bits of every symbol */
    for (i = 0; i < n; i++) {
        c = cw[i] & SYM_MASK;
        for (b = 0; b < SYM_BITS; b++) {
            llr[SYM_BITS * i + b] = adapt_llr((c >> b) & 1,
                                              ADAPT_STRONG_MIN + rng_below(&rng, ADAPT_STRONG_SPAN),
                                              0);
        }
        b1 = rng_below(&rng, SYM_BITS);
        b2 = (b1 + 1 + rng_below(&rng, SYM_BITS - 1)) % SYM_BITS;
        switch (kind_of[i]) {
        case SYM_STRONG_ERROR:
            llr[SYM_BITS * i + b1] = -llr[SYM_BITS * i + b1];
            break;
        case SYM_FADE:
            llr[SYM_BITS * i + b1] = adapt_llr((c >> b1) & 1, magnitude_of[i], 1);
            llr[SYM_BITS * i + b2] = adapt_llr((c >> b2) & 1, magnitude_of[i], 1);
            /* An LLR of 0 reads as bit 0, so a fade at magnitude 0 gets a third wrong bit */
            if (magnitude_of[i] == 0) {
                b = (b2 + 1) % SYM_BITS == b1 ? (b1 + 1) % SYM_BITS : (b2 + 1) % SYM_BITS;
                llr[SYM_BITS * i + b] = adapt_llr((c >> b) & 1, 1, 1);
            }
            break;
        case SYM_WEAK:
            llr[SYM_BITS * i + b1] = adapt_llr((c >> b1) & 1, magnitude_of[i], 0);
            llr[SYM_BITS * i + b2] = adapt_llr((c >> b2) & 1, magnitude_of[i], 0);
            break;
        default:
            break;
        }
        if (kind_of[i] == SYM_STRONG_ERROR || kind_of[i] == SYM_FADE) {
            errors++;
        }
    }
    return errors;
}

/* Hard failures of words first_seed, first_seed + 1, ... at one threshold */
int brc_model_adapt_failures(int setting, int n, int k, int first_seed, int words, int thresh)
{
    static int llr[BRC_MODEL_LLR_LEN];
    int zero[N_MAX];
    int hard[N_MAX];
    int rel[N_MAX];
    int weak[N_MAX];
    int erased[N_MAX];
    int word_out[N_MAX];
    int err_count;
    int rho;
    int failures = 0;
    int result;
    int w;

    memset(zero, 0, sizeof(zero));
    for (w = 0; w < words; w++) {
        if (brc_model_adapt_channel(first_seed + w, setting, n, k, zero, llr) < 0) {
            return -1;
        }
        brc_model_metrics(n, thresh, llr, hard, rel, weak, erased);
        result = brc_model_hard_decode(n, k, hard, erased, word_out, &err_count, &rho);
        if (result == BRC_MODEL_FAILED || result == BRC_MODEL_TOO_MANY_ERASURES) {
            failures++;
        }
    }
    return failures;
}
