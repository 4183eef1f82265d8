#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

#include "bfec_check.h"

#define BLOCKS 14

static unsigned char sent[BLOCKS][BFEC_BLOCK_BITS];
static unsigned char rel[BFEC_BLOCK_BITS];
static unsigned char hard[BFEC_BLOCK_BITS];
static bfec_window_t win;
static bfec_rng_t rng;
static long drained;
static long residual;  /* wrong bits in drained blocks */

static void on_drain(void *ctx, const unsigned char *bits, const uint64_t *syn, int chk_skip,
                     const bfec_block_info_t *info)
{
    (void)ctx;
    (void)syn;
    (void)chk_skip;
    long b = info->seq;
    for (int n = 0; n < BFEC_BLOCK_BITS; n++)
        residual += bits[n] != sent[b][n];
    drained++;
}

static void make_blocks(void)
{
    static unsigned char payload[BFEC_PAYLOAD_BITS];
    static unsigned char line[BFEC_LINE_BITS];
    bfec_tx_reset();
    for (int b = 0; b < BLOCKS; b++) {
        for (int n = 0; n < BFEC_PAYLOAD_BITS; n++)
            payload[n] = bfec_rng_next(&rng) & 1;
        bfec_tx_frame(b, 0, b == 0, payload, sent[b], line);
    }
}

static void push(int b, double ber)
{
    bfec_block_info_t info = {0, b, b == 0, 0};
    memcpy(hard, sent[b], BFEC_BLOCK_BITS);
    if (ber > 0)
        for (int n = 0; n < BFEC_BLOCK_BITS; n++)
            hard[n] ^= bfec_rng_uniform(&rng) < ber;
    bfec_window_push(&win, hard, rel, b == 0, &info);
}

/* Random errors near the staircase threshold: the store must always match the stored bits. */
static void test_stress(int exact, double ber)
{
    drained = 0;
    residual = 0;
    bfec_window_init(&win, on_drain, NULL);
    win.exact = exact;
    int worst = 0;
    for (int b = 0; b < BLOCKS; b++) {
        push(b, ber);
        int bad = bfec_window_check(&win);
        if (bad > worst)
            worst = bad;
    }
    bfec_window_flush(&win);
    printf("%s window at %.2e: flips %lld, fails %lld, stale %lld, replays %lld, unreplayed %lld, "
           "refused %lld, %ld wrong bits left in %ld blocks\n",
           exact ? "exact" : "idealized", ber, win.count.flips, win.count.fails, win.count.stale,
           win.count.replays, win.count.unreplayed, win.count.refused, residual, drained);
    CHECK(worst == 0, "syndrome store differs from the bits in %d codes", worst);
    CHECK(win.count.overflow == 0, "%lld delta queue overflows", win.count.overflow);
    CHECK(win.count.stale_unexpected == 0, "%lld stale decodes outside the second half",
          win.count.stale_unexpected);
    CHECK(drained == BLOCKS, "%ld blocks drained", drained);
    if (!exact)
        CHECK(win.count.stale == 0 && win.count.refused == 0, "idealized window has stale decodes");
}

/* Two decodes that both correct one shared bit at the half boundary: it flips once. */
static void test_crossing(long j, int row, int col, int other_col, int expect_stale)
{
    drained = 0;
    residual = 0;
    bfec_window_init(&win, on_drain, NULL);
    win.exact = 1;
    for (int b = 0; b < j; b++)
        push(b, 0);
    bfec_window_inject(&win, j - 1, row, col);
    bfec_window_inject(&win, j - 1, row, other_col);
    CHECK(bfec_window_check(&win) == 0, "injection left the store inconsistent");
    push((int)j, 0);
    printf("crossing at B(%ld)[%d][%d], pass %ld: flips %lld, stale %lld\n", j - 1, row, col, j,
           win.count.flips, win.count.stale);
    CHECK(win.count.flips == 2, "pass %ld: %lld flips for two errors", j, win.count.flips);
    CHECK(win.count.stale == expect_stale, "pass %ld: %lld stale decodes, expected %d", j,
          win.count.stale, expect_stale);
    CHECK(bfec_window_check(&win) == 0, "pass %ld left the store inconsistent", j);
    for (int b = (int)j + 1; b < BLOCKS; b++)
        push(b, 0);
    bfec_window_flush(&win);
    CHECK(residual == 0 && win.count.flips == 2, "crossing: %ld wrong bits left, %lld flips",
          residual, win.count.flips);
}

/* A reliable bit vetoes the whole decode. */
static void test_veto(void)
{
    drained = 0;
    residual = 0;
    bfec_window_init(&win, on_drain, NULL);
    win.exact = 1;
    for (int b = 0; b < 6; b++)
        push(b, 0);
    bfec_window_inject(&win, 5, 40, 100);
    bfec_window_inject(&win, 5, 40, 200);
    win.rel[5 % WIN_SLOTS][BFEC_COLS * 40 + 100] = 1;
    push(6, 0);
    for (int b = 7; b < BLOCKS; b++)
        push(b, 0);
    bfec_window_flush(&win);
    printf("veto: flips %lld, vetoes %lld, wrong bits left %ld\n", win.count.flips, win.count.vetoes,
           residual);
    CHECK(win.count.vetoes > 0, "no veto on a reliable bit");
    CHECK(residual == 1, "veto: %ld wrong bits left, expected the reliable one only", residual);
}

/* Pass 6 decodes set 6 on lane 1 in its first half, and set 7, which takes the crossing deltas of
 * these row codes, is not decoded before pass 7. The bits left wrong after pass 6 are therefore
 * exactly those of the refused decodes. Every crossing target is in bank 7 of set 7, and the own
 * deltas go to other banks. The inputs of a decision merge two cycles after it, and the room is
 * what is left then: the n entries now, each losing its head at the end of a cycle, with the inputs
 * of the two decisions in flight (a2 from c-2, then a1 from c-1) merged as new entries:
 *   decision 61, rows 200..204: n 0, a2 0, a1 0, room 4, x 1..5, so rows 203 and 204 are refused
 *   decision 62, rows 205..207: n 0, a2 0, a1 3, room 2, so row 207 is refused (u 3)
 *   decision 63, rows 210, 211: n 0, a2 3, a1 2, room 1, so row 211 is refused (u 2)
 *   decision 64, rows 215, 216: n 3, a2 2, a1 1, room 1, so row 216 is refused (u 2)
 * Pass 7 decodes the refused rows again in its first half, where rooms of 4, 3, 3 and 3 take them
 * all. */
static void test_ordered_refusal(void)
{
    static const int error[][3] = {
        /* row, column, refused in pass 6 */
        {200, 7, 0},   {201, 39, 0},  {202, 71, 0},  {203, 103, 1}, {204, 135, 1},
        {205, 167, 0}, {206, 199, 0}, {207, 295, 1}, {210, 231, 0}, {211, 327, 1},
        {215, 263, 0}, {216, 359, 1},
    };
    const int errors = sizeof(error) / sizeof(error[0]);

    drained = 0;
    residual = 0;
    bfec_window_init(&win, on_drain, NULL);
    win.exact = 1;
    for (int b = 0; b < 6; b++)
        push(b, 0);

    bfec_block_info_t info = {0, 6, 0, 0};
    memcpy(hard, sent[6], BFEC_BLOCK_BITS);
    for (int e = 0; e < errors; e++)
        hard[BFEC_COLS * error[e][0] + error[e][1]] ^= 1;
    bfec_window_push(&win, hard, rel, 0, &info);

    printf("ordered refusal, pass 6: flips %lld, refused %lld, stale %lld\n", win.count.flips,
           win.count.refused, win.count.stale);
    CHECK(win.count.refused == 5, "pass 6: %lld refused, expected 5", win.count.refused);
    CHECK(win.count.flips == 7, "pass 6: %lld flips, expected 7", win.count.flips);
    CHECK(win.count.stale == 0 && win.count.overflow == 0, "pass 6: %lld stale, %lld overflows",
          win.count.stale, win.count.overflow);
    for (int e = 0; e < errors; e++) {
        int wrong = win.bits[6 % WIN_SLOTS][BFEC_COLS * error[e][0] + error[e][1]] !=
                    sent[6][BFEC_COLS * error[e][0] + error[e][1]];
        CHECK(wrong == error[e][2], "B(6)[%d][%d] after pass 6: %s", error[e][0], error[e][1],
              wrong ? "still wrong" : "corrected");
    }
    CHECK(bfec_window_check(&win) == 0, "pass 6 left the store inconsistent");

    for (int b = 7; b < BLOCKS; b++)
        push(b, 0);
    bfec_window_flush(&win);
    CHECK(residual == 0 && win.count.flips == errors, "ordered refusal: %ld wrong bits left, %lld flips",
          residual, win.count.flips);
    CHECK(win.count.refused == 5, "%lld refused over the whole run, expected 5", win.count.refused);
    CHECK(win.count.refused_idle == 2 && win.count.refused_oldest == 0,
          "%lld refused with idle banks, expected 2 (rows 203, 204), %lld of the oldest set, expected 0",
          win.count.refused_idle, win.count.refused_oldest);

    /* Same errors with the rule off: all twelve commit in pass 6 and bank 7 goes past four. The
     * room then counts the extra inputs, so the rule would refuse rows 203 and 204, then every row
     * from decision 62 on: 2 + 3 + 2 + 2. */
    drained = 0;
    residual = 0;
    bfec_window_init(&win, on_drain, NULL);
    win.exact = 1;
    win.refusal_off = 1;
    for (int b = 0; b < 6; b++)
        push(b, 0);
    memcpy(hard, sent[6], BFEC_BLOCK_BITS);
    for (int e = 0; e < errors; e++)
        hard[BFEC_COLS * error[e][0] + error[e][1]] ^= 1;
    bfec_window_push(&win, hard, rel, 0, &info);
    printf("refusal off, pass 6: flips %lld, refused %lld, unrefused %lld, queue peak %lld\n",
           win.count.flips, win.count.refused, win.count.unrefused, win.count.queue_peak);
    CHECK(win.count.refused == 0 && win.count.unrefused == 9,
          "rule off, pass 6: %lld refused, %lld unrefused, expected 0 and 9", win.count.refused,
          win.count.unrefused);
    CHECK(win.count.flips == errors && win.count.queue_peak > 4 && win.count.dropped == 0,
          "rule off, pass 6: %lld flips, queue peak %lld, %lld dropped", win.count.flips,
          win.count.queue_peak, win.count.dropped);
    CHECK(bfec_window_check(&win) == 0, "rule off: pass 6 left the store inconsistent");
    for (int b = 7; b < BLOCKS; b++)
        push(b, 0);
    bfec_window_flush(&win);
    CHECK(residual == 0 && win.count.flips == errors, "rule off: %ld wrong bits left, %lld flips",
          residual, win.count.flips);
}

int main(void)
{
    bfec_rng_seed(&rng, 17);
    make_blocks();

    test_stress(0, 4.5e-3);
    test_stress(1, 4.5e-3);
    test_stress(1, 5.5e-3);

    /* even pass: (j, 511) in the first half and (j-1, 0) in the second share B(j-1)[0][511] */
    test_crossing(6, 0, 511, 260, 1);
    /* odd pass: (j-1, 511) in the first half and (j, 0) and (j, 100) in the second */
    test_crossing(7, 511, 0, 100, 2);
    test_veto();
    test_ordered_refusal();

    printf("%ld checks, %ld failed\n", checks, failures);
    if (failures || checks == 0) {
        printf("TEST FAILED\n");
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
