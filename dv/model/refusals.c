#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>
#include <unistd.h>

#include "bfec_internal.h"
#include "bfec_jobs.h"
#include "bfec_model.h"

#define WARM_FRAMES 4
#define COOL_FRAMES 6
#define MAX_POINTS 8
#define MAX_JOBS 64

/* Chain 0 applies the refusal rule as the design does, chain 1 commits every refused candidate. */
enum { RULE_ON, RULE_OFF, CHAINS };

typedef struct {
    long frames;
    long long bit_errors;
    long error_frames;
    long flagged;
    long silent;
} output_t;

typedef struct {
    long long pre_errors;
    long long pre_bits;
    long frames;
    long long decodes;
    long long refused;
    long long refused_oldest;
    long long refused_idle;
    long refused_frames;       /* counted frames whose pass refused at least one decode */
    long long refused_peak;    /* most refusals in one frame's pass */
    long long unrefused;
    long long overflow[CHAINS];
    long long dropped;
    long long queue_peak;
    long long stale_unexpected;
    long differ_frames;        /* output frames that differ between the chains */
    long long differ_bits;
    long long flips[CHAINS];
    output_t out[CHAINS];
} result_t;

typedef struct {
    long frames;
    int jobs;
    unsigned long seed;
    double pre_ber;
} options_t;

static options_t opt = {2000, 2, 1, 0};

/* CHAIN OUTPUTS */

typedef struct {
    unsigned char payload[BFEC_PAYLOAD_BITS];
    int tuser;
} held_t;

static held_t held[CHAINS][16];
static int held_count[CHAINS];
static long out_index[CHAINS];

static void take_outputs(bfec_rx_t **rx, unsigned char (*payloads)[BFEC_PAYLOAD_BITS], long total,
                         result_t *res)
{
    bfec_frame_result_t fr;

    for (int c = 0; c < CHAINS; c++)
        while (held_count[c] < 16 && bfec_rx_take(rx[c], held[c][held_count[c]].payload, &fr))
            held[c][held_count[c]++].tuser = fr.tuser;

    /* pair the chains frame by frame; the framer is the same in both, so the counts agree */
    int pairs = held_count[RULE_ON] < held_count[RULE_OFF] ? held_count[RULE_ON] : held_count[RULE_OFF];
    for (int k = 0; k < pairs; k++) {
        long frame = 1 + out_index[RULE_ON]++;
        out_index[RULE_OFF]++;
        if (frame < WARM_FRAMES || frame >= total - COOL_FRAMES)
            continue;
        const unsigned char *sent = payloads[frame % 16];
        long differ = held[RULE_ON][k].tuser != held[RULE_OFF][k].tuser;
        for (int c = 0; c < CHAINS; c++) {
            long errors = 0;
            for (int n = 0; n < BFEC_PAYLOAD_BITS; n++)
                errors += held[c][k].payload[n] != sent[n];
            output_t *o = &res->out[c];
            o->frames++;
            o->bit_errors += errors;
            o->error_frames += errors > 0;
            o->flagged += held[c][k].tuser;
            o->silent += !held[c][k].tuser && errors > 0;
        }
        long bits = 0;
        for (int n = 0; n < BFEC_PAYLOAD_BITS; n++)
            bits += held[RULE_ON][k].payload[n] != held[RULE_OFF][k].payload[n];
        res->differ_bits += bits;
        res->differ_frames += differ || bits;
    }
    for (int c = 0; c < CHAINS; c++) {
        memmove(held[c], held[c] + pairs, (held_count[c] - pairs) * sizeof(held_t));
        held_count[c] -= pairs;
    }
}

/* WORKER */

static void run_worker(int job, long frames, int fd)
{
    static unsigned char payloads[16][BFEC_PAYLOAD_BITS];
    static unsigned char block[BFEC_BLOCK_BITS];
    static unsigned char line[BFEC_LINE_BITS];
    static double y[BFEC_LINE_BITS];
    static signed char llr[BFEC_LINE_BITS];
    result_t res;
    bfec_rng_t data_rng;
    bfec_rng_t noise_rng;
    bfec_rx_cfg_t cfg;
    bfec_rx_t *rx[CHAINS];
    long total = WARM_FRAMES + frames + COOL_FRAMES;

    memset(&res, 0, sizeof(res));
    bfec_rx_cfg_default(&cfg);
    for (int c = 0; c < CHAINS; c++) {
        rx[c] = bfec_rx_new(&cfg);
        bfec_rx_set_exact(rx[c], 1);
        bfec_rx_set_refusal(rx[c], c == RULE_ON);
    }
    const bfec_window_count_t *on = bfec_rx_window_count(rx[RULE_ON]);

    /* seeds as in bfec_perf, so that a run with the same seed, jobs and frames sees its channel */
    uint64_t seed = opt.seed * 1000003ULL + (uint64_t)job * 7919ULL + (uint64_t)(opt.pre_ber * 1e9);
    bfec_rng_seed(&data_rng, seed);
    bfec_rng_seed(&noise_rng, seed ^ 0x5deece66dULL);
    bfec_tx_reset();

    for (long f = 0; f < total; f++) {
        unsigned char *payload = payloads[f % 16];
        int counted = f >= WARM_FRAMES && f < total - COOL_FRAMES;

        for (int n = 0; n < BFEC_PAYLOAD_BITS; n++)
            payload[n] = bfec_rng_next(&data_rng) & 1;
        bfec_tx_frame((int)(f & 0xffff), 0, f == 0, payload, block, line);
        bfec_chan_awgn_soft(line, BFEC_LINE_BITS, opt.pre_ber, &noise_rng, y);
        for (int n = 0; n < BFEC_LINE_BITS; n++)
            llr[n] = bfec_chan_quantize(y[n]);
        if (counted) {
            for (int n = 0; n < BFEC_LINE_BITS; n++)
                res.pre_errors += (llr[n] < 0) != line[n];
            res.pre_bits += BFEC_LINE_BITS;
        }

        bfec_window_count_t before = *on;
        long long unrefused_before = bfec_rx_window_count(rx[RULE_OFF])->unrefused;
        for (int c = 0; c < CHAINS; c++)
            for (int t = 0; t < BFEC_FRAME_WORDS; t++)
                bfec_rx_word(rx[c], llr + BFEC_LANES * t);
        if (counted) {
            long long refused = on->refused - before.refused;
            res.frames++;
            res.decodes += on->decodes - before.decodes;
            res.refused += refused;
            res.refused_oldest += on->refused_oldest - before.refused_oldest;
            res.refused_idle += on->refused_idle - before.refused_idle;
            res.refused_frames += refused > 0;
            if (refused > res.refused_peak)
                res.refused_peak = refused;
            res.unrefused += bfec_rx_window_count(rx[RULE_OFF])->unrefused - unrefused_before;
        }
        take_outputs(rx, payloads, total, &res);
    }

    for (int c = 0; c < CHAINS; c++)
        bfec_rx_flush(rx[c]);
    take_outputs(rx, payloads, total, &res);
    for (int c = 0; c < CHAINS; c++) {
        const bfec_window_count_t *w = bfec_rx_window_count(rx[c]);
        res.overflow[c] = w->overflow;
        res.flips[c] = w->flips;
        res.stale_unexpected += w->stale_unexpected;
        if (c == RULE_OFF) {
            res.dropped = w->dropped;
            res.queue_peak = w->queue_peak;
        }
        bfec_rx_free(rx[c]);
    }
    if (write(fd, &res, sizeof(res)) != (ssize_t)sizeof(res))
        exit(2);
}

/* POINT */

static void add_result(void *sum_bytes, const void *part_bytes)
{
    result_t *sum = sum_bytes;
    const result_t *part = part_bytes;

    sum->pre_errors += part->pre_errors;
    sum->pre_bits += part->pre_bits;
    sum->frames += part->frames;
    sum->decodes += part->decodes;
    sum->refused += part->refused;
    sum->refused_oldest += part->refused_oldest;
    sum->refused_idle += part->refused_idle;
    sum->refused_frames += part->refused_frames;
    if (part->refused_peak > sum->refused_peak)
        sum->refused_peak = part->refused_peak;
    sum->unrefused += part->unrefused;
    sum->dropped += part->dropped;
    if (part->queue_peak > sum->queue_peak)
        sum->queue_peak = part->queue_peak;
    sum->stale_unexpected += part->stale_unexpected;
    sum->differ_frames += part->differ_frames;
    sum->differ_bits += part->differ_bits;
    for (int c = 0; c < CHAINS; c++) {
        sum->overflow[c] += part->overflow[c];
        sum->flips[c] += part->flips[c];
        sum->out[c].frames += part->out[c].frames;
        sum->out[c].bit_errors += part->out[c].bit_errors;
        sum->out[c].error_frames += part->out[c].error_frames;
        sum->out[c].flagged += part->out[c].flagged;
        sum->out[c].silent += part->out[c].silent;
    }
}

static int run_point(result_t *sum)
{
    return bfec_run_jobs(opt.jobs, opt.frames, sizeof(*sum), run_worker, add_result, sum);
}

/* REPORT */

static void report(double point, const result_t *r, long secs)
{
    double frames = (double)r->frames;
    double payload_bits = frames * BFEC_PAYLOAD_BITS;

    printf("\npre-FEC BER %.1e, measured %.4e, %ld frames, %ld s\n", point,
           (double)r->pre_errors / (double)r->pre_bits, r->frames, secs);
    printf("  component decodes          %lld (%.1f per frame)\n", r->decodes, r->decodes / frames);
    printf("  refused                    %lld (%.3e per frame, %.3e per decode)\n", r->refused,
           r->refused / frames, (double)r->refused / (double)r->decodes);
    if (!r->refused)
        printf("  refusal rate, 95%% bound    below %.2e per frame (none in %ld frames)\n",
               3.0 / frames, r->frames);
    printf("  refused, oldest set        %lld\n", r->refused_oldest);
    printf("  refused, banks idle        %lld\n", r->refused_idle);
    printf("  frames with a refusal      %ld, at most %lld in one frame\n", r->refused_frames,
           r->refused_peak);
    printf("  %-26s %-12s %-12s\n", "", "rule on", "rule off");
    printf("  %-26s %-12lld %-12lld\n", "staircase flips", r->flips[RULE_ON], r->flips[RULE_OFF]);
    printf("  %-26s %-12.3e %-12.3e\n", "post-FEC BER", r->out[RULE_ON].bit_errors / payload_bits,
           r->out[RULE_OFF].bit_errors / payload_bits);
    printf("  %-26s %-12lld %-12lld\n", "post-FEC bit errors", r->out[RULE_ON].bit_errors,
           r->out[RULE_OFF].bit_errors);
    printf("  %-26s %-12ld %-12ld\n", "frames with errors", r->out[RULE_ON].error_frames,
           r->out[RULE_OFF].error_frames);
    printf("  %-26s %-12ld %-12ld\n", "frames flagged", r->out[RULE_ON].flagged,
           r->out[RULE_OFF].flagged);
    printf("  %-26s %-12ld %-12ld\n", "silent failures", r->out[RULE_ON].silent,
           r->out[RULE_OFF].silent);
    printf("  %-26s %-12lld %-12lld\n", "queue entries past four", r->overflow[RULE_ON],
           r->overflow[RULE_OFF]);
    printf("  rule off: candidates the rule refuses %lld, deepest queue %lld, deltas dropped %lld\n",
           r->unrefused, r->queue_peak, r->dropped);
    printf("  output frames that differ between the chains: %ld (%lld bits)\n", r->differ_frames,
           r->differ_bits);
}

static void usage(void)
{
    fprintf(stderr, "usage: bfec_refusals [-n FRAMES] [-j JOBS] [-s SEED] PRE_BER...\n");
    exit(2);
}

int main(int argc, char **argv)
{
    double points[MAX_POINTS];
    int point_count = 0;
    int c;

    while ((c = getopt(argc, argv, "n:j:s:")) != -1) {
        switch (c) {
        case 'n':
            opt.frames = atol(optarg);
            break;
        case 'j':
            opt.jobs = atoi(optarg);
            break;
        case 's':
            opt.seed = strtoul(optarg, NULL, 0);
            break;
        default:
            usage();
        }
    }
    for (int i = optind; i < argc && point_count < MAX_POINTS; i++)
        points[point_count++] = atof(argv[i]);
    if (!point_count || opt.jobs < 1 || opt.jobs > MAX_JOBS || opt.frames < opt.jobs)
        usage();

    printf("AWGN, %ld frames per point (each job adds %d lead-in and %d run-out frames), %d jobs, "
           "seed %lu, cycle-exact window, default configuration\n",
           opt.frames, WARM_FRAMES, COOL_FRAMES, opt.jobs, opt.seed);

    int failed = 0;
    long differ = 0;
    for (int p = 0; p < point_count; p++) {
        result_t r;
        time_t start = time(NULL);
        opt.pre_ber = points[p];
        if (run_point(&r)) {
            printf("point %.1e: a job failed\n", points[p]);
            failed = 1;
            continue;
        }
        report(points[p], &r, (long)(time(NULL) - start));
        differ += r.differ_frames;

        /* a run that breaks the window's own rules measures nothing */
        if (r.overflow[RULE_ON] || r.stale_unexpected || r.dropped) {
            printf("  broken run: %lld overflows with the rule on, %lld stale decodes outside the "
                   "second half, %lld deltas dropped with the rule off\n",
                   r.overflow[RULE_ON], r.stale_unexpected, r.dropped);
            failed = 1;
        }
        for (int ch = 0; ch < CHAINS; ch++)
            if (r.out[ch].frames != opt.frames) {
                printf("  chain %d compared %ld frames, expected %ld\n", ch, r.out[ch].frames,
                       opt.frames);
                failed = 1;
            }
        fflush(stdout);
    }
    printf("\noutputs %s with the refusal rule off\n", differ ? "CHANGE" : "do not change");
    return failed;
}
