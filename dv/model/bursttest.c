#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

#include "bfec_check.h"

#define AWGN_FRAMES 64
#define AWGN_SHARE_MAX 0.01 /* the rule's aim at the specified input scale */
#define MAX_LENGTH 600
#define SLOT_CODEWORDS 5 /* a burst of up to 600 LLRs and one clean codeword after it */
#define BURSTS_PER_FRAME (1024 / SLOT_CODEWORDS)

static unsigned char line[BFEC_LINE_BITS];
static signed char llr[BFEC_LINE_BITS];
static bfec_soft_frame_t soft;
static bfec_rng_t rng;

/* Inner codewords of random information, then LLRs: noise-free at +-12 for pre_ber 0, else
   AWGN. */
static void channel(double pre_ber, unsigned seed)
{
    unsigned char info[BFEC_INNER_K];

    for (int c = 0; c < 1024; c++) {
        for (int k = 0; k < BFEC_INNER_K; k++)
            info[k] = bfec_rng_next(&rng) & 1;
        bfec_ldpc_encode(info, line + BFEC_INNER_N * c);
    }
    if (pre_ber > 0)
        bfec_chan_awgn(line, pre_ber, seed, llr);
    else
        for (int n = 0; n < BFEC_LINE_BITS; n++)
            llr[n] = line[n] ? -12 : 12;
}

static void frame_runs(void)
{
    for (int c = 0; c < 1024; c++) {
        unsigned char sat[BFEC_INNER_N];
        const signed char *cw = llr + BFEC_INNER_N * c;
        for (int n = 0; n < BFEC_INNER_N; n++)
            sat[n] = cw[n] >= BFEC_SAT_LLR || cw[n] <= -BFEC_SAT_LLR;
        bfec_burst_runs(sat, &soft.sat_run[c], &soft.sat_head[c], &soft.sat_tail[c]);
        soft.unsat[c] = (unsigned char)bfec_ldpc_unsat(cw);
    }
}

/* Within one codeword of a codeword that fails at least BFEC_UNSAT_HEAVY checks. */
static int near_heavy(int c)
{
    for (int d = c - 1; d <= c + 1; d++)
        if (d >= 0 && d < 1024 && soft.unsat[d] >= BFEC_UNSAT_HEAVY)
            return 1;
    return 0;
}

/* Codewords marked by AWGN alone, after the receiver's inner decoding of one stream. */
static double awgn_share(double pre_ber)
{
    static bfec_soft_frame_t frames[2];
    bfec_rx_cfg_t cfg;
    unsigned char mark[1024];
    bfec_burst_edge_t prev = {BFEC_SAT_RUN_MAX, 0};
    long marked = 0;

    bfec_rx_cfg_default(&cfg);
    bfec_rx_t *rx = bfec_rx_new(&cfg);
    for (int f = 0; f <= AWGN_FRAMES; f++) {
        channel(pre_ber, 9000 + (unsigned)f);
        bfec_rx_decode_frame(rx, llr, f == 0, &frames[f % 2]);
        if (f == 0)
            continue;
        const bfec_soft_frame_t *older = &frames[(f - 1) % 2];
        const bfec_soft_frame_t *newer = &frames[f % 2];
        bfec_burst_edge_t next = {newer->sat_head[0], newer->unsat[0] >= BFEC_UNSAT_HEAVY};
        bfec_burst_marks(older, &prev, &next, cfg.n_burst, mark);
        prev.run = older->sat_tail[1023];
        prev.heavy = older->unsat[1023] >= BFEC_UNSAT_HEAVY;
        for (int c = 0; c < 1024; c++)
            marked += mark[c];
    }
    bfec_rx_free(rx);
    return (double)marked / (1024.0 * AWGN_FRAMES);
}

/* Bursts of 1 to 600 saturated wrong-sign LLRs at every start position within a codeword,
   one per slot of five codewords. Every codeword touched by a burst of n_burst or more must be
   marked, and on the noise-free channel no other codeword except next to one that fails
   BFEC_UNSAT_HEAVY checks. */
static void burst_detection(double pre_ber, int n_burst)
{
    unsigned char mark[1024];
    unsigned char expect[1024];
    bfec_burst_edge_t none = {0, 0};
    long bursts = 0;
    long touched_cw = 0;
    long missed = 0;
    long extra = 0;
    int slot = 0;
    unsigned seed = 20000;

    memset(expect, 0, sizeof(expect));
    channel(pre_ber, seed++);
    for (int length = 1; length <= MAX_LENGTH; length++) {
        for (int start = 0; start < BFEC_INNER_N; start++) {
            long first = (long)BFEC_INNER_N * SLOT_CODEWORDS * slot + start;
            for (long n = first; n < first + length; n++)
                llr[n] = line[n] ? 15 : -16;
            if (length >= n_burst) {
                for (long c = first / BFEC_INNER_N; c <= (first + length - 1) / BFEC_INNER_N; c++)
                    expect[c] = 1;
                bursts++;
            }
            if (++slot < BURSTS_PER_FRAME && !(length == MAX_LENGTH && start == BFEC_INNER_N - 1))
                continue;

            frame_runs();
            bfec_burst_marks(&soft, &none, &none, n_burst, mark);
            for (int c = 0; c < 1024; c++) {
                touched_cw += expect[c];
                missed += expect[c] && !mark[c];
                extra += !expect[c] && mark[c];
                if (expect[c])
                    CHECK(mark[c], "BER %g: codeword %d of a burst unmarked (last burst %d at %d)",
                          pre_ber, c, length, start);
                else if (pre_ber == 0)
                    CHECK(!mark[c] || near_heavy(c),
                          "noise-free codeword %d marked (last burst %d at %d)", c, length, start);
            }
            slot = 0;
            memset(expect, 0, sizeof(expect));
            channel(pre_ber, seed++);
        }
    }
    printf("bursts of %d to %d saturated LLRs, every start, pre-FEC BER %g: %ld bursts, %ld "
           "codewords touched, %ld unmarked, %ld other codewords marked\n",
           n_burst, MAX_LENGTH, pre_ber, bursts, touched_cw, missed, extra);
}

/* Runs of 1 to 9 at the start of a stream's first codeword and at the end of its last. */
static void stream_edges(int n_burst)
{
    unsigned char mark[1024];
    bfec_burst_edge_t edge = {BFEC_SAT_RUN_MAX, 0};

    for (int length = 1; length < n_burst; length++) {
        channel(0.0, 32000);
        for (int n = 0; n < length; n++) {
            llr[n] = line[n] ? 15 : -16;
            llr[BFEC_LINE_BITS - 1 - n] = line[BFEC_LINE_BITS - 1 - n] ? 15 : -16;
        }
        frame_runs();
        bfec_burst_marks(&soft, &edge, &edge, n_burst, mark);
        CHECK(mark[0] && mark[1023], "stream edge run of %d: first %d last %d", length, mark[0],
              mark[1023]);
    }
}

/* n_burst 0 marks every codeword, and 16 or more only those near a heavy one. */
static void extremes(void)
{
    unsigned char mark[1024];
    int count[2] = {0, 0};
    bfec_burst_edge_t none = {0, 0};

    channel(1e-2, 31000);
    for (long n = 1000; n < 1100; n++)
        llr[n] = line[n] ? 15 : -16;
    frame_runs();
    bfec_burst_marks(&soft, &none, &none, 0, mark);
    for (int c = 0; c < 1024; c++)
        count[0] += mark[c];
    bfec_burst_marks(&soft, &none, &none, 16, mark);
    for (int c = 0; c < 1024; c++)
        count[1] += mark[c];
    for (int c = 0; c < 1024; c++)
        count[1] -= near_heavy(c);
    CHECK(count[0] == 1024 && count[1] == 0, "n_burst 0 marks %d, 16 marks %d beyond heavy", count[0],
          count[1]);
}

int main(void)
{
    bfec_rx_cfg_t cfg;

    bfec_rx_cfg_default(&cfg);
    bfec_rng_seed(&rng, 4711);
    for (int i = 0; i < 2; i++) {
        double pre_ber = i ? 1e-2 : 5e-3;
        double share = awgn_share(pre_ber);
        printf("AWGN at pre-FEC BER %g, n_burst %d: %.3f%% of %d codewords marked\n", pre_ber,
               cfg.n_burst, 100.0 * share, 1024 * AWGN_FRAMES);
        CHECK(share < AWGN_SHARE_MAX, "AWGN share %.3f%% at %g", 100.0 * share, pre_ber);
    }
    for (int scale = 14; scale <= 16; scale += 2) {
        bfec_chan_set_scale(scale);
        printf("input scale %d steps per unit amplitude, pre-FEC BER 1e-2: %.3f%% marked\n", scale,
               100.0 * awgn_share(1e-2));
    }
    bfec_chan_set_scale(BFEC_CHAN_SCALE);
    burst_detection(0.0, cfg.n_burst);
    burst_detection(1e-2, cfg.n_burst);
    stream_edges(cfg.n_burst);
    extremes();
    printf("%ld checks, %ld failures\n", checks, failures);
    if (failures) {
        printf("TEST FAILED\n");
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
