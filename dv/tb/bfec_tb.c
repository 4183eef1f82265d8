#include <string.h>

#include "bfec_model.h"

#define BEAT_WORDS (BFEC_BEAT_BITS / 32)
#define LINE_WORDS (BFEC_LANES / 32)
#define LLR_WORDS (BFEC_LANES / 4)

/* Frames stay on this side and cross DPI one payload word, line word or beat at a time.
   Whole-frame array arguments expand to one statement per element in Verilator's C++. */
static unsigned char tx_payload[BFEC_PAYLOAD_BITS];
static unsigned char tx_block[BFEC_BLOCK_BITS];
static unsigned char line[BFEC_LINE_BITS];
static signed char llr[BFEC_LINE_BITS];
static unsigned char rx_payload[BFEC_PAYLOAD_BITS];

/* TRANSMITTER */
/* Payload bits 64 index to 64 index + 63, bit n of bits first; bits past the payload are ignored. */
void tbtop_payload_word(int index, unsigned long long bits)
{
    for (int n = 0; n < 64; n++) {
        int position = 64 * index + n;
        if (position >= BFEC_PAYLOAD_BITS)
            break;
        tx_payload[position] = (unsigned char)((bits >> n) & 1);
    }
}

void tbtop_tx_frame(int mfc, int status, int start)
{
    bfec_tx_frame(mfc, status, start, tx_payload, tx_block, line);
}

/* Row r of the last block, column c in bit c % 32 of word c / 32. */
void tbtop_block_row(int r, unsigned int *words)
{
    memset(words, 0, sizeof(unsigned int) * (BFEC_COLS / 32));
    for (int c = 0; c < BFEC_COLS; c++)
        if (tx_block[BFEC_COLS * r + c] & 1)
            words[c / 32] |= 1u << (c % 32);
}

/* LINE AND CHANNEL */
/* Line word t, lane l in bit l % 32 of word l / 32. */
void tbtop_line_word(int t, unsigned int *words)
{
    memset(words, 0, sizeof(unsigned int) * LINE_WORDS);
    for (int l = 0; l < BFEC_LANES; l++)
        if (line[BFEC_LANES * t + l] & 1)
            words[l / 32] |= 1u << (l % 32);
}

void tbtop_set_line_word(int t, const unsigned int *words)
{
    for (int l = 0; l < BFEC_LANES; l++)
        line[BFEC_LANES * t + l] = (unsigned char)((words[l / 32] >> (l % 32)) & 1);
}

void tbtop_chan_awgn(double pre_ber, unsigned int seed)
{
    bfec_chan_awgn(line, pre_ber, seed, llr);
}

/* LLRs of line word t, lane l in byte l % 4 of word l / 4. */
void tbtop_llr_word(int t, unsigned int *words)
{
    memset(words, 0, sizeof(unsigned int) * LLR_WORDS);
    for (int l = 0; l < BFEC_LANES; l++)
        words[l / 4] |= (unsigned int)(unsigned char)llr[BFEC_LANES * t + l] << (8 * (l % 4));
}

/* RECEIVER */
void tbtop_rx_push_word(const unsigned int *words)
{
    signed char word[BFEC_LANES];
    for (int l = 0; l < BFEC_LANES; l++)
        word[l] = (signed char)(words[l / 4] >> (8 * (l % 4)));
    bfec_rx_push_word(word);
}

/* Takes the next frame into the beat buffer; returns 0 when none is waiting. */
int tbtop_rx_pop_frame(int *tuser, int *mfc)
{
    return bfec_rx_pop_frame(rx_payload, tuser, mfc);
}

/* Beat b of the frame taken last, payload bit 1024 b + 32 w + n in bit n of word w. */
void tbtop_rx_beat(int b, unsigned int *words)
{
    memset(words, 0, sizeof(unsigned int) * BEAT_WORDS);
    for (int n = 0; n < BFEC_BEAT_BITS; n++) {
        int position = BFEC_BEAT_BITS * b + n;
        if (position >= BFEC_PAYLOAD_BITS)
            break;
        if (rx_payload[position] & 1)
            words[n / 32] |= 1u << (n % 32);
    }
}
