#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

static _Thread_local unsigned char tx_prev[BFEC_BLOCK_BITS];

/* FRAME LAYOUT */

int bfec_is_payload(int row, int col)
{
    if (col >= BFEC_INFO_COLS)
        return 0;
    if (row == 0 && col < HDR_BITS)
        return 0;
    if (row % 32 == 31 && col >= OUTER_PAR_COL)
        return 0;
    return 1;
}

void bfec_prbs_fill(int mfc, unsigned char *out)
{
    uint32_t s = ((uint32_t)(mfc & 0xffff) << 15) | (~(uint32_t)mfc & 0x7fff);
    for (int n = 0; n < BFEC_PAYLOAD_BITS; n++) {
        out[n] = (unsigned char)((s >> 30) & 1);
        s = ((s << 1) & 0x7fffffff) | (((s >> 30) ^ (s >> 27)) & 1);
    }
}

void bfec_outer_gather(const unsigned char *block, int cw, unsigned char *bits)
{
    for (int i = 0; i < BFEC_OUTER_N; i++)
        bits[i] = block[BFEC_COLS * (32 * cw + i / BFEC_INFO_COLS) + i % BFEC_INFO_COLS];
}

static void outer_scatter(const unsigned char *bits, int cw, unsigned char *block)
{
    for (int i = 0; i < BFEC_OUTER_N; i++)
        block[BFEC_COLS * (32 * cw + i / BFEC_INFO_COLS) + i % BFEC_INFO_COLS] = bits[i];
}

/* Header, scrambled payload and outer parity; staircase parity columns left zero. */
void bfec_frame_build(int mfc, int status, int start, const unsigned char *payload,
                      unsigned char *block)
{
    static _Thread_local unsigned char prbs[BFEC_PAYLOAD_BITS];
    static _Thread_local unsigned char bits[BFEC_OUTER_N];

    memset(block, 0, BFEC_BLOCK_BITS);

    /* header */
    for (int i = 0; i < 128; i++)
        block[i] = (unsigned char)align_bit(i);
    for (int i = 0; i < 16; i++)
        block[HDR_MFC_LSB + i] = (unsigned char)((mfc >> i) & 1);
    for (int i = 0; i < 8; i++)
        block[HDR_STATUS_LSB + i] = (unsigned char)((status >> i) & 1);
    if (start)
        for (int i = 0; i < 16; i++)
            block[HDR_START_LSB + i] = (unsigned char)((START_PATTERN >> i) & 1);

    /* scrambled payload */
    bfec_prbs_fill(mfc, prbs);
    int n = 0;
    for (int r = 0; r < BFEC_ROWS; r++)
        for (int c = 0; c < BFEC_INFO_COLS; c++)
            if (bfec_is_payload(r, c)) {
                block[BFEC_COLS * r + c] = (payload[n] & 1) ^ prbs[n];
                n++;
            }

    /* outer parity */
    for (int m = 0; m < BFEC_OUTER_CW; m++) {
        bfec_outer_gather(block, m, bits);
        bfec_outer_parity(bits);
        outer_scatter(bits, m, block);
    }
}

/* Inner encoding of a whole block into line order. */
void bfec_block_to_line(const unsigned char *block, unsigned char *line)
{
    for (int c = 0; c < 1024; c++)
        bfec_ldpc_encode(block + BFEC_COLS * (c / 2) + 256 * (c % 2), line + BFEC_INNER_N * c);
}

/* TRANSMITTER */

void bfec_tx_reset(void)
{
    memset(tx_prev, 0, sizeof(tx_prev));
}

void bfec_tx_frame(int mfc, int status, int start, const unsigned char *payload,
                   unsigned char *block, unsigned char *line)
{
    if (start)
        memset(tx_prev, 0, sizeof(tx_prev));
    bfec_frame_build(mfc, status, start, payload, block);
    bfec_sc_encode(tx_prev, block);
    memcpy(tx_prev, block, BFEC_BLOCK_BITS);
    bfec_block_to_line(block, line);
}
