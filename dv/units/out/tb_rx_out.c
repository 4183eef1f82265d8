#include <stdint.h>
#include <string.h>

#include "bfec_model.h"

#define ROW_WORDS (BFEC_COLS / 32)
#define BEAT_WORDS (BFEC_BEAT_BITS / 32)
#define HDR_BITS 256
#define PARITY_COL 423

/* Blocks of the frame being built and of the one before it, one bit per byte. */
static unsigned char payload[BFEC_PAYLOAD_BITS];
static unsigned char line[BFEC_LINE_BITS];
static unsigned char tx[BFEC_BLOCK_BITS];
static unsigned char tx_prev[BFEC_BLOCK_BITS];
static unsigned char drained[BFEC_BLOCK_BITS];
static unsigned char drained_prev[BFEC_BLOCK_BITS];
static unsigned char fixed[BFEC_BLOCK_BITS];
static unsigned char fixed_prev[BFEC_BLOCK_BITS];
static const unsigned char zero[BFEC_BLOCK_BITS];
static long long syn[BFEC_ROWS];
static unsigned int expect[BFEC_BEATS * BEAT_WORDS];

static int is_payload(int row, int col)
{
    if (col >= BFEC_INFO_COLS)
        return 0;
    if (row == 0 && col < HDR_BITS)
        return 0;
    if (row % 32 == 31 && col >= PARITY_COL)
        return 0;
    return 1;
}

static int cw_index(int m, int i)
{
    return BFEC_COLS * (32 * m + i / BFEC_INFO_COLS) + i % BFEC_INFO_COLS;
}

static void random_bits(uint32_t seed, unsigned char *bits, int count)
{
    uint32_t x = seed ? seed : 1u;
    for (int n = 0; n < count; n++) {
        if (n % 32 == 0) {
            x ^= x << 13;
            x ^= x >> 17;
            x ^= x << 5;
        }
        bits[n] = (unsigned char)((x >> (n % 32)) & 1);
    }
}

/* Row-code syndromes of the set whose column part is prev and row part is cur. */
static void syndromes(const unsigned char *prev, const unsigned char *cur, long long *out)
{
    unsigned char bits[BFEC_SC_N];
    for (int r = 0; r < BFEC_ROWS; r++) {
        for (int p = 0; p < BFEC_ROWS; p++)
            bits[p] = prev[BFEC_COLS * p + r];
        memcpy(bits + BFEC_ROWS, cur + BFEC_COLS * r, BFEC_COLS);
        out[r] = bfec_sc_syndrome(bits);
    }
}

/* New stream state: nothing before the next block, transmitter restarted. */
void tbo_reset(void)
{
    memset(tx, 0, sizeof(tx));
    memset(drained, 0, sizeof(drained));
    memset(fixed, 0, sizeof(fixed));
    memset(tx_prev, 0, sizeof(tx_prev));
    memset(drained_prev, 0, sizeof(drained_prev));
    memset(fixed_prev, 0, sizeof(fixed_prev));
    bfec_tx_reset();
}

/* The last block built becomes the previous one. */
void tbo_next(void)
{
    memcpy(tx_prev, tx, sizeof(tx));
    memcpy(drained_prev, drained, sizeof(drained));
    memcpy(fixed_prev, fixed, sizeof(fixed));
}

/* Transmitted block of a random payload. bad_align re-encodes the staircase parity
   after corrupting the alignment word, so that only the header is wrong. */
void tbo_build(unsigned int seed, int mfc, int status, int start, int zero_block, int bad_align)
{
    random_bits(seed, payload, BFEC_PAYLOAD_BITS);
    if (zero_block) {
        memset(tx, 0, sizeof(tx));
    } else {
        bfec_tx_frame(mfc, status, start, payload, tx, line);
        if (bad_align) {
            for (int i = 0; i < 8; i++)
                tx[3 * i] ^= 1;
            bfec_sc_encode(start ? zero : tx_prev, tx);
        }
    }
    memcpy(drained, tx, sizeof(tx));
    memcpy(fixed, tx, sizeof(tx));
}

/* Residual error: the drained bit differs from the sent one. */
void tbo_flip_bit(int row, int col)
{
    drained[BFEC_COLS * row + col] ^= 1;
    fixed[BFEC_COLS * row + col] ^= 1;
}

void tbo_flip(int m, int i)
{
    drained[cw_index(m, i)] ^= 1;
    fixed[cw_index(m, i)] ^= 1;
}

/* Correction applied by a codeword that did not fail. */
void tbo_correct(int m, int i)
{
    fixed[cw_index(m, i)] ^= 1;
}

/* Drained syndromes; returns 1 when a row code of the corrected block is not zero. */
int tbo_close(void)
{
    static long long check[BFEC_ROWS];
    int bad = 0;
    syndromes(drained_prev, drained, syn);
    syndromes(fixed_prev, fixed, check);
    for (int r = 0; r < BFEC_ROWS; r++)
        if (check[r] != 0)
            bad = 1;
    return bad;
}

/* 32 bits of row 0 from column lsb, of the corrected block or the drained one. */
unsigned int tbo_header(int from_drained, int lsb)
{
    const unsigned char *b = from_drained ? drained : fixed;
    unsigned int v = 0;
    for (int i = 0; i < 32; i++)
        v |= (unsigned int)(b[lsb + i] & 1) << i;
    return v;
}

/* Expected beats: corrected payload descrambled with counter mfc, last beat zero padded.
   Returns the number of bits that differ from the sent payload. */
int tbo_expect(int mfc)
{
    uint32_t s = ((uint32_t)(mfc & 0xffff) << 15) | (~(uint32_t)mfc & 0x7fff);
    int n = 0;
    int diff = 0;
    memset(expect, 0, sizeof(expect));
    for (int r = 0; r < BFEC_ROWS; r++)
        for (int c = 0; c < BFEC_COLS; c++) {
            if (!is_payload(r, c))
                continue;
            unsigned bit = (fixed[BFEC_COLS * r + c] & 1) ^ ((s >> 30) & 1);
            s = ((s << 1) & 0x7fffffff) | (((s >> 30) ^ (s >> 27)) & 1);
            if (bit)
                expect[n / 32] |= 1u << (n % 32);
            if (bit != (payload[n] & 1u))
                diff++;
            n++;
        }
    return diff;
}

void tbo_beat(int k, unsigned int *words)
{
    memcpy(words, expect + BEAT_WORDS * k, sizeof(unsigned int) * BEAT_WORDS);
}

/* Drained rows 2p and 2p+1 packed 32 columns a word, and their row-code syndromes. */
void tbo_pair(int p, unsigned int *words, long long *syn_pair)
{
    memset(words, 0, sizeof(unsigned int) * 2 * ROW_WORDS);
    for (int j = 0; j < 2; j++) {
        const unsigned char *row = drained + BFEC_COLS * (2 * p + j);
        for (int c = 0; c < BFEC_COLS; c++)
            if (row[c] & 1)
                words[ROW_WORDS * j + c / 32] |= 1u << (c % 32);
        syn_pair[j] = syn[2 * p + j];
    }
}
