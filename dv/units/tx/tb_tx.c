#include <string.h>

#include "bfec_model.h"

#define BEAT_WORDS (BFEC_BEAT_BITS / 32)
#define LINE_WORDS (BFEC_LANES / 32)

/* The frame is held here and crosses DPI a beat or a line word at a time, which keeps the
   imported arrays small for every simulator. */
static unsigned char payload[BFEC_PAYLOAD_BITS];
static unsigned char block[BFEC_BLOCK_BITS];
static unsigned char line[BFEC_LINE_BITS];

void tbt_reset(void)
{
    bfec_tx_reset();
}

void tbt_payload_clear(void)
{
    memset(payload, 0, sizeof(payload));
}

/* Bit b of word w is payload bit 1024 * beat + 32 w + b; bits past the payload are ignored. */
void tbt_payload_beat(int beat, const unsigned int *words)
{
    for (int n = 0; n < BFEC_BEAT_BITS; n++) {
        int index = BFEC_BEAT_BITS * beat + n;
        if (index >= BFEC_PAYLOAD_BITS)
            break;
        payload[index] = (unsigned char)((words[n / 32] >> (n % 32)) & 1);
    }
}

void tbt_frame(int mfc, int status, int start)
{
    bfec_tx_frame(mfc, status, start, payload, block, line);
}

/* Line word t of the last frame, lane l in bit l % 32 of word l / 32. */
void tbt_line_word(int t, unsigned int *words)
{
    memset(words, 0, sizeof(unsigned int) * LINE_WORDS);
    for (int l = 0; l < BFEC_LANES; l++)
        if (line[BFEC_LANES * t + l] & 1)
            words[l / 32] |= 1u << (l % 32);
}
