#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

const uint64_t bfec_align_word[2] = {0x1f0c8c438c296d52ULL, 0x37bf42e81b776557ULL};

uint16_t gf11_exp[2 * GF11_ORDER];
uint16_t gf11_log[GF11_ORDER + 1];
uint16_t gf14_exp[2 * GF14_ORDER];
uint16_t gf14_log[GF14_ORDER + 1];

static uint64_t sc_h_table[BFEC_SC_N];
static uint64_t sc_rem[BFEC_SC_N];         /* x^d mod GEN_SC */
static uint64_t outer_rem[BFEC_OUTER_N];   /* x^d mod GEN_OUTER */
static uint16_t outer_h[BFEC_OUTER_N][4];  /* S1,S3,S5,S7 column of bit i */

typedef struct {
    const uint16_t *exp;
    const uint16_t *log;
    int order;
} field_t;

static const field_t field11 = {gf11_exp, gf11_log, GF11_ORDER};
static const field_t field14 = {gf14_exp, gf14_log, GF14_ORDER};

static unsigned fmul(const field_t *f, unsigned a, unsigned b)
{
    if (!a || !b)
        return 0;
    return f->exp[f->log[a] + f->log[b]];
}

static unsigned fdiv(const field_t *f, unsigned a, unsigned b)
{
    if (!a)
        return 0;
    return f->exp[f->log[a] + f->order - f->log[b]];
}

static unsigned fpow_alpha(const field_t *f, long long e)
{
    e %= f->order;
    if (e < 0)
        e += f->order;
    return f->exp[e];
}

/* TABLES */

static void field_init(uint16_t *exp, uint16_t *log, unsigned poly, int m, int order)
{
    unsigned x = 1;
    for (int i = 0; i < order; i++) {
        exp[i] = (uint16_t)x;
        exp[i + order] = (uint16_t)x;
        log[x] = (uint16_t)i;
        x <<= 1;
        if (x >> m)
            x ^= poly;
    }
    log[0] = 0;
}

static void rem_init(uint64_t *rem, int count, uint64_t gen, int deg)
{
    uint64_t r = 1;
    uint64_t top = 1ULL << deg;
    for (int d = 0; d < count; d++) {
        rem[d] = r;
        r <<= 1;
        if (r & top)
            r ^= gen;
    }
}

__attribute__((constructor)) void bfec_tables_init(void)
{
    static int done;
    if (done)
        return;
    done = 1;

    field_init(gf11_exp, gf11_log, GF11_POLY, 11, GF11_ORDER);
    field_init(gf14_exp, gf14_log, GF14_POLY, 14, GF14_ORDER);

    for (int p = 0; p < BFEC_SC_N; p++) {
        long long e = BFEC_SC_N - 1 - p;
        uint64_t s1 = fpow_alpha(&field11, e);
        uint64_t s3 = fpow_alpha(&field11, 3 * e);
        uint64_t s5 = fpow_alpha(&field11, 5 * e);
        sc_h_table[p] = s1 | (s3 << 11) | (s5 << 22);
    }
    rem_init(sc_rem, BFEC_SC_N, GEN_SC, GEN_SC_DEG);

    for (int i = 0; i < BFEC_OUTER_N; i++) {
        long long e = BFEC_OUTER_N - 1 - i;
        for (int j = 0; j < 4; j++)
            outer_h[i][j] = (uint16_t)fpow_alpha(&field14, (2 * j + 1) * e);
    }
    rem_init(outer_rem, BFEC_OUTER_N, GEN_OUTER, GEN_OUTER_DEG);
}

/* BOUNDED-DISTANCE SOLVER */

/* Berlekamp-Massey on S[1..2t]: the locator into lambda[0..2t], and the register length. */
static int bch_locator(const field_t *f, const unsigned *syn, int t, unsigned *lambda)
{
    unsigned prev[9] = {1};
    unsigned temp[9];
    int length = 0;
    int shift = 1;
    unsigned prev_disc = 1;

    for (int k = 0; k < 2 * t; k++) {
        unsigned disc = syn[k + 1];
        for (int i = 1; i <= length; i++)
            disc ^= fmul(f, lambda[i], syn[k + 1 - i]);
        if (!disc) {
            shift++;
            continue;
        }
        unsigned scale = fdiv(f, disc, prev_disc);
        memcpy(temp, lambda, sizeof(temp));
        for (int i = 0; i + shift <= 2 * t; i++)
            lambda[i + shift] ^= fmul(f, scale, prev[i]);
        if (2 * length <= k) {
            length = k + 1 - length;
            memcpy(prev, temp, sizeof(prev));
            prev_disc = disc;
            shift = 1;
        } else {
            shift++;
        }
    }
    return length;
}

/* Locator, then a root search over the n kept positions.
   Position p is the coefficient of x^(n-1-p). Returns the count or -1. */
static int bch_solve(const field_t *f, const unsigned *syn, int t, int n, int *pos)
{
    unsigned lambda[9] = {1};
    int length = bch_locator(f, syn, t, lambda);

    int degree = 0;
    for (int i = 1; i <= 2 * t; i++)
        if (lambda[i])
            degree = i;
    if (degree != length || degree > t)
        return -1;
    if (degree == 0)
        return 0;

    /* single error: the locator root gives the position directly */
    if (degree == 1) {
        int e = f->log[lambda[1]];
        if (e > n - 1)
            return -1;
        pos[0] = n - 1 - e;
        return 1;
    }

    /* root search, position ascending: each step multiplies term i by alpha^i */
    int term[9];
    for (int i = 1; i <= degree; i++) {
        if (!lambda[i]) {
            term[i] = -1;
            continue;
        }
        long long x = ((long long)f->log[lambda[i]] - (long long)i * (n - 1)) % f->order;
        term[i] = (int)(x < 0 ? x + f->order : x);
    }

    int found = 0;
    for (int p = 0; p < n; p++) {
        unsigned sum = 1;
        for (int i = 1; i <= degree; i++) {
            if (term[i] < 0)
                continue;
            sum ^= f->exp[term[i]];
            term[i] += i;
            if (term[i] >= f->order)
                term[i] -= f->order;
        }
        if (!sum) {
            if (found == degree)
                return -1;
            pos[found++] = p;
        }
    }
    return found == degree ? found : -1;
}

/* STAIRCASE COMPONENT CODE */

uint64_t bfec_sc_h(int p)
{
    return sc_h_table[p];
}

long long bfec_sc_syndrome(const unsigned char *bits)
{
    uint64_t syn = 0;
    for (int p = 0; p < BFEC_SC_N; p++)
        if (bits[p])
            syn ^= sc_h_table[p];
    return (long long)syn;
}

int bfec_sc_decode(long long syn, int *pos)
{
    unsigned s[7];
    int found[3];

    if (!syn)
        return 0;
    s[1] = (unsigned)(syn & 0x7ff);
    s[3] = (unsigned)((syn >> 11) & 0x7ff);
    s[5] = (unsigned)((syn >> 22) & 0x7ff);
    s[2] = fmul(&field11, s[1], s[1]);
    s[4] = fmul(&field11, s[2], s[2]);
    s[6] = fmul(&field11, s[3], s[3]);

    int count = bch_solve(&field11, s, 3, BFEC_SC_N, found);
    if (count <= 0)
        return -1;

    /* accept only a pattern that reproduces the syndrome */
    uint64_t check = 0;
    for (int i = 0; i < count; i++)
        check ^= sc_h_table[found[i]];
    if (check != (uint64_t)syn)
        return -1;
    for (int i = 0; i < count; i++)
        pos[i] = found[i];
    return count;
}

/* Row parity of every row of block against the columns of prev. */
void bfec_sc_encode(const unsigned char *prev, unsigned char *block)
{
    for (int r = 0; r < BFEC_ROWS; r++) {
        uint64_t rem = 0;
        for (int p = 0; p < 512; p++)
            if (prev[BFEC_COLS * p + r])
                rem ^= sc_rem[BFEC_SC_N - 1 - p];
        const unsigned char *row = block + BFEC_COLS * r;
        for (int c = 0; c < BFEC_INFO_COLS; c++)
            if (row[c])
                rem ^= sc_rem[BFEC_SC_N - 1 - 512 - c];
        for (int d = 0; d < SC_PAR; d++)
            block[BFEC_COLS * r + 511 - d] = (unsigned char)((rem >> d) & 1);
    }
}

/* OUTER CODE */

void bfec_outer_syndromes(const unsigned char *bits, int *syn)
{
    unsigned s[4] = {0, 0, 0, 0};
    for (int i = 0; i < BFEC_OUTER_N; i++) {
        if (!bits[i])
            continue;
        for (int j = 0; j < 4; j++)
            s[j] ^= outer_h[i][j];
    }
    for (int j = 0; j < 4; j++)
        syn[j] = (int)s[j];
}

static void outer_power_sums(const int *syn, unsigned *s)
{
    for (int j = 0; j < 4; j++)
        s[2 * j + 1] = (unsigned)syn[j] & 0x3fff;
    for (int j = 2; j <= 8; j += 2)
        s[j] = fmul(&field14, s[j / 2], s[j / 2]);
}

int bfec_outer_length(const int *syn)
{
    unsigned s[9];
    unsigned lambda[9] = {1};
    outer_power_sums(syn, s);
    return bch_locator(&field14, s, 4, lambda);
}

int bfec_outer_decode(const int *syn, int *pos)
{
    unsigned s[9];
    int found[4];

    if (!syn[0] && !syn[1] && !syn[2] && !syn[3])
        return 0;
    outer_power_sums(syn, s);

    int count = bch_solve(&field14, s, 4, BFEC_OUTER_N, found);
    if (count <= 0)
        return -1;

    unsigned check[4] = {0, 0, 0, 0};
    for (int i = 0; i < count; i++)
        for (int j = 0; j < 4; j++)
            check[j] ^= outer_h[found[i]][j];
    for (int j = 0; j < 4; j++)
        if (check[j] != ((unsigned)syn[j] & 0x3fff))
            return -1;
    for (int i = 0; i < count; i++)
        pos[i] = found[i];
    return count;
}

void bfec_outer_parity(unsigned char *bits)
{
    uint64_t rem = 0;
    for (int i = 0; i < BFEC_OUTER_N - GEN_OUTER_DEG; i++)
        if (bits[i])
            rem ^= outer_rem[BFEC_OUTER_N - 1 - i];
    for (int d = 0; d < GEN_OUTER_DEG; d++)
        bits[BFEC_OUTER_N - 1 - d] = (unsigned char)((rem >> d) & 1);
}
