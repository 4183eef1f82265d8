#include <string.h>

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
