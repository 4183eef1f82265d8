#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

#include "bfec_check.h"

#define MAX_FRAMES 64

static unsigned char payloads[MAX_FRAMES][BFEC_PAYLOAD_BITS];
static unsigned char block[BFEC_BLOCK_BITS];
static unsigned char line[BFEC_LINE_BITS];
static unsigned char lines[MAX_FRAMES][BFEC_LINE_BITS];
static signed char llr[MAX_FRAMES][BFEC_LINE_BITS];
static unsigned char got[BFEC_PAYLOAD_BITS];
static bfec_rng_t rng;

/* Transmit frames 0..count-1 of one stream and pass them through AWGN (pre_ber 0: clean). */
static void make_stream(int count, double pre_ber, unsigned seed, int mfc0)
{
    bfec_tx_reset();
    for (int f = 0; f < count; f++) {
        for (int n = 0; n < BFEC_PAYLOAD_BITS; n++)
            payloads[f][n] = bfec_rng_next(&rng) & 1;
        bfec_tx_frame((mfc0 + f) & 0xffff, 0x3c, f == 0, payloads[f], block, line);
        memcpy(lines[f], line, BFEC_LINE_BITS);
        if (pre_ber > 0)
            bfec_chan_awgn(line, pre_ber, seed + f, llr[f]);
        else
            for (int i = 0; i < BFEC_LINE_BITS; i++)
                llr[f][i] = line[i] ? -12 : 12;
    }
}

/* Push the stream shifted by lead LLRs of noise; returns words pushed. */
static long push_stream(int count, int lead, int tail_words)
{
    static signed char word[BFEC_LANES];
    long total = (long)count * BFEC_LINE_BITS + lead + (long)tail_words * BFEC_LANES;
    long pushed = 0;
    for (long base = 0; base < total; base += BFEC_LANES) {
        for (int l = 0; l < BFEC_LANES; l++) {
            long n = base + l - lead;
            if (n < 0 || n >= (long)count * BFEC_LINE_BITS)
                word[l] = (signed char)((bfec_rng_next(&rng) % 31) - 15);
            else
                word[l] = llr[n / BFEC_LINE_BITS][n % BFEC_LINE_BITS];
        }
        bfec_rx_push_word(word);
        pushed++;
    }
    return pushed;
}

/* Pop every frame and compare with the transmitted payloads from frame first on. */
static int compare_out(int first, int expect_clean, int *flagged, int *silent)
{
    int tuser;
    int mfc;
    int n = 0;
    *flagged = 0;
    *silent = 0;
    while (bfec_rx_pop_frame(got, &tuser, &mfc)) {
        int f = first + n;
        int diff = 0;
        if (f < MAX_FRAMES)
            for (int i = 0; i < BFEC_PAYLOAD_BITS; i++)
                diff += got[i] != payloads[f][i];
        *flagged += tuser;
        if (!tuser && diff) {
            (*silent)++;
            printf("frame %d: %d wrong bits, not flagged\n", f, diff);
        }
        if (expect_clean)
            CHECK(!tuser && !diff, "frame %d: tuser %d, %d wrong bits", f, tuser, diff);
        n++;
    }
    return n;
}

static void test_clean(int lead)
{
    int flagged;
    int silent;
    bfec_rx_reset();
    make_stream(10, 0, 0, 100);
    push_stream(10, lead, 0);
    bfec_rx_end_input();
    int offset;
    int polarity;
    int state = bfec_rx_state(&offset, &polarity);

    /* first frame beat by beat */
    unsigned int data[32];
    int last = 0;
    int tuser = 1;
    int beats = 0;
    int wrong = 0;
    while (!last && bfec_rx_pop_beat(data, &last, &tuser)) {
        for (int b = 0; b < BFEC_BEAT_BITS; b++) {
            int n = BFEC_BEAT_BITS * beats + b;
            int bit = (data[b / 32] >> (b % 32)) & 1;
            wrong += bit != (n < BFEC_PAYLOAD_BITS ? payloads[1][n] : 0);
        }
        beats++;
    }
    CHECK(beats == BFEC_BEATS && last && !tuser && !wrong,
          "beats of frame 1: %d beats, last %d, tuser %d, %d wrong bits", beats, last, tuser, wrong);

    int frames = 1 + compare_out(2, 1, &flagged, &silent);
    CHECK(frames == 9, "clean stream at lead %d: %d frames out", lead, frames);
    CHECK(state == 2 && offset == lead % BFEC_LANES && polarity == 0,
          "clean stream at lead %d: state %d offset %d polarity %d", lead, state, offset, polarity);
    CHECK(bfec_rx_counter(BFEC_CNT_SC_FLIPS) == 0 && bfec_rx_counter(BFEC_CNT_INNER_CORR) == 0 &&
              bfec_rx_counter(BFEC_CNT_OUTER_CORR) == 0,
          "clean stream corrected bits");
    CHECK(bfec_rx_counter(BFEC_CNT_LOCKS) == 1, "clean stream locks %lld",
          bfec_rx_counter(BFEC_CNT_LOCKS));
}

static void test_awgn(double pre_ber, int frames, unsigned seed)
{
    int flagged;
    int silent;
    bfec_rx_reset();
    make_stream(frames, pre_ber, seed, 7);
    push_stream(frames, 333, 0);
    bfec_rx_end_input();
    int out = compare_out(1, 0, &flagged, &silent);
    printf("AWGN %.2e: %d frames out, %d flagged, %d silent; inner %lld, staircase %lld, "
           "vetoes %lld, outer %lld\n",
           pre_ber, out, flagged, silent, bfec_rx_counter(BFEC_CNT_INNER_CORR),
           bfec_rx_counter(BFEC_CNT_SC_FLIPS), bfec_rx_counter(BFEC_CNT_VETOES),
           bfec_rx_counter(BFEC_CNT_OUTER_CORR));
    CHECK(out == frames - 1, "AWGN %.2e: %d frames out", pre_ber, out);
    CHECK(silent == 0, "AWGN %.2e: %d silent failures", pre_ber, silent);
    CHECK(flagged <= 2, "AWGN %.2e: %d frames flagged", pre_ber, flagged);
}

static void impair(const bfec_imp_t *imp, int count, int frames)
{
    bfec_imp_apply(&llr[0][0], &lines[0][0], 0, (long long)frames * BFEC_LINE_BITS, imp, count);
}

static long long frame_pos(int frame, int word, int lane)
{
    return (long long)frame * BFEC_LINE_BITS + (long long)word * BFEC_LANES + lane;
}

/* Slip and slip-back two codewords apart inside one frame: the framer never sees it. */
static void test_slip_inside(void)
{
    int flagged;
    int silent;
    bfec_imp_t imp = {BFEC_IMP_SLIP, frame_pos(5, 77, 300), 2 * BFEC_INNER_N};
    bfec_rx_reset();
    make_stream(12, 0, 0, 40);
    impair(&imp, 1, 12);
    push_stream(12, 0, 0);
    bfec_rx_end_input();
    int out = compare_out(1, 1, &flagged, &silent);
    CHECK(out == 11, "slip inside a frame: %d frames out", out);
    CHECK(bfec_rx_counter(BFEC_CNT_SLIPS) == 0, "slip inside a frame taken by the framer");
    CHECK(bfec_rx_counter(BFEC_CNT_BURST_CW) > 0, "inverted codewords not marked as a burst");
}

/* Slip late in frame 8, slip-back late in frame 9: two slips, lock held, nothing silent. */
static void test_slip_across(void)
{
    int flagged;
    int silent;
    long long start = frame_pos(8, 250, 0);
    bfec_imp_t imp = {BFEC_IMP_SLIP, start, frame_pos(9, 250, 0) - start};
    bfec_rx_reset();
    make_stream(14, 0, 0, 900);
    impair(&imp, 1, 14);
    push_stream(14, 0, 0);
    bfec_rx_end_input();
    int out = compare_out(1, 0, &flagged, &silent);
    printf("slip across an alignment word: %d frames out, %d flagged, slips %lld\n", out, flagged,
           bfec_rx_counter(BFEC_CNT_SLIPS));
    CHECK(out == 13, "slip across frames: %d frames out", out);
    CHECK(silent == 0, "slip across frames: %d silent failures", silent);
    CHECK(bfec_rx_counter(BFEC_CNT_SLIPS) == 2 && bfec_rx_counter(BFEC_CNT_LOSSES) == 0,
          "slip across frames: slips %lld losses %lld", bfec_rx_counter(BFEC_CNT_SLIPS),
          bfec_rx_counter(BFEC_CNT_LOSSES));
}

/* Wrong-sign burst over a whole codeword and across a row, inside a word and across words. */
static void test_burst_rows(void)
{
    int flagged;
    int silent;
    bfec_imp_t imp[2] = {
        {BFEC_IMP_BURST, frame_pos(4, 10, 200), 500},
        {BFEC_IMP_BURST, frame_pos(6, 20, 1000), 700},
    };
    bfec_rx_reset();
    make_stream(10, 0, 0, 3);
    impair(imp, 2, 10);
    push_stream(10, 0, 0);
    bfec_rx_end_input();
    int out = compare_out(1, 1, &flagged, &silent);
    CHECK(out == 9, "bursts over rows: %d frames out", out);
}

/* Six frames of loss of signal from word 100 of frame 5, then relock. */
static void test_los(void)
{
    int flagged;
    int silent;
    int tuser;
    int mfc;
    bfec_imp_t imp = {BFEC_IMP_LOS, frame_pos(5, 100, 0), 6LL * BFEC_LINE_BITS};
    bfec_rx_reset();
    make_stream(16, 0, 0, 1234);
    impair(&imp, 1, 16);
    push_stream(16, 0, 0);
    bfec_rx_end_input();

    /* frames 1..4 from the first lock, then the new stream */
    int out = 0;
    silent = 0;
    flagged = 0;
    int good_after = 0;
    while (bfec_rx_pop_frame(got, &tuser, &mfc)) {
        int frame = (mfc - 1234) & 0xffff;
        int diff = 0;
        if (frame < 16)
            for (int i = 0; i < BFEC_PAYLOAD_BITS; i++)
                diff += got[i] != payloads[frame][i];
        silent += !tuser && (frame >= 16 || diff);
        flagged += tuser;
        good_after += frame > 11 && !tuser && !diff;
        out++;
    }
    printf("loss of signal: %d frames out, %d flagged, locks %lld, losses %lld\n", out, flagged,
           bfec_rx_counter(BFEC_CNT_LOCKS), bfec_rx_counter(BFEC_CNT_LOSSES));
    CHECK(silent == 0, "loss of signal: %d silent failures", silent);
    CHECK(bfec_rx_counter(BFEC_CNT_LOCKS) == 2 && bfec_rx_counter(BFEC_CNT_LOSSES) == 1,
          "loss of signal: locks %lld losses %lld", bfec_rx_counter(BFEC_CNT_LOCKS),
          bfec_rx_counter(BFEC_CNT_LOSSES));
    CHECK(good_after >= 3, "loss of signal: %d good frames after relock", good_after);
}

int main(void)
{
    bfec_rng_seed(&rng, 5);

    test_clean(0);
    test_clean(517);
    test_awgn(5e-3, 12, 100);
    test_awgn(1e-2, 12, 200);
    test_slip_inside();
    test_slip_across();
    test_burst_rows();
    test_los();

    printf("%ld checks, %ld failed\n", checks, failures);
    if (failures || checks == 0) {
        printf("TEST FAILED\n");
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
