#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

/* Row syndromes (positions 512..1023) and column syndromes (positions 0..511) of one block. */
void tbw_block_syndromes(const unsigned char *blk, long long *row_syn, long long *col_syn)
{
    unsigned char bits[BFEC_SC_N];

    for (int r = 0; r < BFEC_ROWS; r++) {
        memset(bits, 0, sizeof(bits));
        memcpy(bits + BFEC_COLS, blk + BFEC_COLS * r, BFEC_COLS);
        row_syn[r] = bfec_sc_syndrome(bits);
    }
    for (int c = 0; c < BFEC_COLS; c++) {
        memset(bits, 0, sizeof(bits));
        for (int r = 0; r < BFEC_ROWS; r++)
            bits[r] = blk[BFEC_COLS * r + c];
        col_syn[c] = bfec_sc_syndrome(bits);
    }
}

/* Row-code syndromes of set b from the drained blocks b-1 and b; returns the mismatches. */
int tbw_row_code_mismatches(const unsigned char *prev, const unsigned char *cur,
                            const long long *got)
{
    unsigned char bits[BFEC_SC_N];
    int bad = 0;

    for (int r = 0; r < BFEC_ROWS; r++) {
        for (int p = 0; p < BFEC_ROWS; p++)
            bits[p] = prev[BFEC_COLS * p + r];
        memcpy(bits + BFEC_COLS, cur + BFEC_COLS * r, BFEC_COLS);
        if (bfec_sc_syndrome(bits) != got[r])
            bad++;
    }
    return bad;
}

/* Number of bits where two blocks differ, and the first such bit (or -1). */
int tbw_block_diff(const unsigned char *a, const unsigned char *b, int *first)
{
    int diff = 0;

    *first = -1;
    for (int i = 0; i < BFEC_BLOCK_BITS; i++) {
        if (a[i] != b[i]) {
            if (diff == 0)
                *first = i;
            diff++;
        }
    }
    return diff;
}

/* Reliable bits whose drained value differs from the received one: the window flipped them. */
int tbw_reliable_flips(const unsigned char *got, const unsigned char *rx, const unsigned char *rel)
{
    int count = 0;

    for (int i = 0; i < BFEC_BLOCK_BITS; i++)
        if (rel[i] && got[i] != rx[i])
            count++;
    return count;
}

/* REFERENCE WINDOW */

#define TBW_MODELS 2
#define TBW_MAX_DRAINS 24

typedef struct {
    unsigned char bits[BFEC_BLOCK_BITS];
    long long syn[BFEC_ROWS];
    int chk_skip;
    long seq;
} tbw_drain_t;

typedef struct {
    bfec_window_t win;
    tbw_drain_t drain[TBW_MAX_DRAINS];
    int drains;
    int lost; /* drains past TBW_MAX_DRAINS */
} tbw_model_t;

static tbw_model_t models[TBW_MODELS];

static void tbw_on_drain(void *ctx, const unsigned char *bits, const uint64_t *syn, int chk_skip,
                         const bfec_block_info_t *info)
{
    tbw_model_t *m = ctx;

    if (m->drains == TBW_MAX_DRAINS) {
        m->lost++;
        return;
    }
    tbw_drain_t *d = &m->drain[m->drains++];
    memcpy(d->bits, bits, BFEC_BLOCK_BITS);
    for (int r = 0; r < BFEC_ROWS; r++)
        d->syn[r] = (long long)syn[r];
    d->chk_skip = chk_skip;
    d->seq = info->seq;
}

static tbw_model_t *tbw_model(int m)
{
    return m >= 0 && m < TBW_MODELS ? &models[m] : NULL;
}

/* A fresh window with the design's pass schedule. */
void tbw_model_start(int m)
{
    tbw_model_t *t = tbw_model(m);

    bfec_window_init(&t->win, tbw_on_drain, t);
    t->win.exact = 1;
    t->drains = 0;
    t->lost = 0;
}

void tbw_model_push(int m, const unsigned char *bits, const unsigned char *rel, int sos,
                    int start_flag, int seq)
{
    bfec_block_info_t info = {0, seq, sos, start_flag};

    bfec_window_push(&tbw_model(m)->win, bits, rel, sos || start_flag, &info);
}

/* The input has ended: absent passes until every held block is drained. */
void tbw_model_flush(int m)
{
    bfec_window_flush(&tbw_model(m)->win);
}

/* Drains so far, or -1 when some did not fit. */
int tbw_model_drains(int m)
{
    tbw_model_t *t = tbw_model(m);

    return t->lost ? -1 : t->drains;
}

/* Event totals as the design counts them: flips, vetoes, stale, refused, unreplayed. */
void tbw_model_counts(int m, long long *counts)
{
    const bfec_window_count_t *c = &tbw_model(m)->win.count;

    counts[0] = c->flips;
    counts[1] = c->vetoes;
    counts[2] = c->stale;
    counts[3] = c->refused;
    counts[4] = c->unreplayed;
}

/* Block number and chk_skip of drain n, or -1 when there is no such drain. */
int tbw_model_drain_info(int m, int n, int *chk_skip)
{
    tbw_model_t *t = tbw_model(m);

    if (n < 0 || n >= t->drains)
        return -1;
    *chk_skip = t->drain[n].chk_skip;
    return (int)t->drain[n].seq;
}

/* Wrong bits in the first rows of drain n, and the first wrong bit (or -1). */
int tbw_model_bit_errors(int m, int n, const unsigned char *got, int rows, int *first)
{
    const tbw_drain_t *d = &tbw_model(m)->drain[n];
    int bad = 0;

    *first = -1;
    for (int i = 0; i < BFEC_COLS * rows; i++) {
        if (got[i] != d->bits[i]) {
            if (bad == 0)
                *first = i;
            bad++;
        }
    }
    return bad;
}

/* Wrong row-code syndromes in the first rows of drain n. */
int tbw_model_syn_errors(int m, int n, const long long *got, int rows)
{
    const tbw_drain_t *d = &tbw_model(m)->drain[n];
    int bad = 0;

    for (int r = 0; r < rows; r++)
        bad += got[r] != d->syn[r];
    return bad;
}
