#include <math.h>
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
#define MAX_POINTS 64
#define MAX_JOBS 64

enum { CHAIN_FIXED, CHAIN_FLOAT, CHAINS };
static const char *chain_name[CHAINS] = {"fixed", "float"};

typedef struct {
    long frames;
    long long bit_errors;
    long error_frames;
    long flagged;
    long silent;
    long false_flags;
    long long inner_corr;
    long long sc_flips;
    long long vetoes;
    long long outer_corr;
    long long stale;
    long long refused;
    long long unreplayed;
    long long overflow;
    long long stale_unexpected;
    long losses;
} chain_result_t;

typedef struct {
    long long pre_errors;
    long long pre_bits;
    chain_result_t chain[CHAINS];
} point_result_t;

typedef struct {
    double pre_ber;
    long frames;
    int jobs;
    unsigned long seed;
    int use_float;
    int impair;
    int exact;
    int rel_thresh;
} options_t;

static options_t opt = {0, 820, 8, 1, 1, 0, 1, -1};

/* Impairment mix per frame: one saturated wrong-sign burst and one erasure run. */
static int frame_impairments(bfec_rng_t *rng, bfec_imp_t *imp)
{
    imp[0].kind = BFEC_IMP_BURST;
    imp[0].length = 32 + (long long)(bfec_rng_next(rng) % 600);
    imp[0].start = (long long)(bfec_rng_next(rng) % (BFEC_LINE_BITS - imp[0].length));
    imp[1].kind = BFEC_IMP_ERASURE;
    imp[1].length = 100 + (long long)(bfec_rng_next(rng) % 900);
    imp[1].start = (long long)(bfec_rng_next(rng) % (BFEC_LINE_BITS - imp[1].length));
    return 2;
}

static void float_impairments(double *y, const unsigned char *line, const bfec_imp_t *imp,
                              int count)
{
    for (int k = 0; k < count; k++)
        for (long long n = imp[k].start; n < imp[k].start + imp[k].length; n++)
            y[n] = imp[k].kind == BFEC_IMP_BURST ? (line[n] ? 15.0 : -16.0) : 0.0;
}

static void collect(bfec_rx_t *rx, unsigned char (*payloads)[BFEC_PAYLOAD_BITS],
                    long *out_index, long first_frame, long total_frames, chain_result_t *res)
{
    static unsigned char got[BFEC_PAYLOAD_BITS];
    bfec_frame_result_t fr;

    while (bfec_rx_take(rx, got, &fr)) {
        long frame = first_frame + (*out_index)++;
        if (frame < WARM_FRAMES || frame >= total_frames - COOL_FRAMES)
            continue;
        const unsigned char *sent = payloads[frame % 16];
        long errors = 0;
        for (int n = 0; n < BFEC_PAYLOAD_BITS; n++)
            errors += got[n] != sent[n];
        res->frames++;
        res->bit_errors += errors;
        res->error_frames += errors > 0;
        res->flagged += fr.tuser;
        res->silent += !fr.tuser && errors > 0;
        res->false_flags += fr.tuser && errors == 0;
    }
}

static void run_worker(int job, long frames, int fd)
{
    static unsigned char payloads[16][BFEC_PAYLOAD_BITS];
    static unsigned char block[BFEC_BLOCK_BITS];
    static unsigned char line[BFEC_LINE_BITS];
    static double y[BFEC_LINE_BITS];
    static signed char llr[BFEC_LINE_BITS];
    static bfec_soft_frame_t soft;
    point_result_t res;
    bfec_rng_t data_rng;
    bfec_rng_t noise_rng;
    bfec_rx_cfg_t cfg;
    long total = WARM_FRAMES + frames + COOL_FRAMES;
    long out_index[CHAINS] = {0, 0};

    memset(&res, 0, sizeof(res));
    bfec_rx_cfg_default(&cfg);
    if (opt.rel_thresh >= 0)
        cfg.rel_thresh = opt.rel_thresh;
    bfec_rx_t *rx[CHAINS];
    rx[CHAIN_FIXED] = bfec_rx_new(&cfg);
    rx[CHAIN_FLOAT] = opt.use_float ? bfec_rx_new(&cfg) : NULL;
    bfec_rx_set_exact(rx[CHAIN_FIXED], opt.exact);
    if (rx[CHAIN_FLOAT])
        bfec_rx_set_exact(rx[CHAIN_FLOAT], opt.exact);

    uint64_t seed = opt.seed * 1000003ULL + (uint64_t)job * 7919ULL + (uint64_t)(opt.pre_ber * 1e9);
    bfec_rng_seed(&data_rng, seed);
    bfec_rng_seed(&noise_rng, seed ^ 0x5deece66dULL);
    double scale = bfec_chan_get_scale();
    bfec_tx_reset();

    for (long f = 0; f < total; f++) {
        bfec_imp_t imp[2];
        int imp_count = 0;
        unsigned char *payload = payloads[f % 16];

        for (int n = 0; n < BFEC_PAYLOAD_BITS; n++)
            payload[n] = bfec_rng_next(&data_rng) & 1;
        bfec_tx_frame((int)(f & 0xffff), 0, f == 0, payload, block, line);
        bfec_chan_awgn_soft(line, BFEC_LINE_BITS, opt.pre_ber, &noise_rng, y);
        for (int n = 0; n < BFEC_LINE_BITS; n++)
            llr[n] = bfec_chan_quantize(y[n]);
        if (opt.impair) {
            imp_count = frame_impairments(&noise_rng, imp);
            bfec_imp_apply(llr, line, 0, BFEC_LINE_BITS, imp, imp_count);
        }

        if (f >= WARM_FRAMES && f < total - COOL_FRAMES) {
            for (int n = 0; n < BFEC_LINE_BITS; n++)
                res.pre_errors += (llr[n] < 0) != line[n];
            res.pre_bits += BFEC_LINE_BITS;
        }

        for (int t = 0; t < BFEC_FRAME_WORDS; t++)
            bfec_rx_word(rx[CHAIN_FIXED], llr + BFEC_LANES * t);
        collect(rx[CHAIN_FIXED], payloads, &out_index[CHAIN_FIXED], 1, total,
                &res.chain[CHAIN_FIXED]);

        if (rx[CHAIN_FLOAT]) {
            for (int n = 0; n < BFEC_LINE_BITS; n++)
                y[n] *= scale;
            if (imp_count)
                float_impairments(y, line, imp, imp_count);
            bfec_rx_decode_frame_float(rx[CHAIN_FLOAT], y, f == 0, &soft);
            bfec_rx_soft_frame(rx[CHAIN_FLOAT], &soft);
            collect(rx[CHAIN_FLOAT], payloads, &out_index[CHAIN_FLOAT], 0, total,
                    &res.chain[CHAIN_FLOAT]);
        }
    }

    for (int c = 0; c < CHAINS; c++) {
        if (!rx[c])
            continue;
        bfec_rx_flush(rx[c]);
        collect(rx[c], payloads, &out_index[c], c == CHAIN_FIXED ? 1 : 0, total, &res.chain[c]);
        chain_result_t *r = &res.chain[c];
        r->inner_corr = bfec_rx_get_counter(rx[c], BFEC_CNT_INNER_CORR);
        r->sc_flips = bfec_rx_get_counter(rx[c], BFEC_CNT_SC_FLIPS);
        r->vetoes = bfec_rx_get_counter(rx[c], BFEC_CNT_VETOES);
        r->outer_corr = bfec_rx_get_counter(rx[c], BFEC_CNT_OUTER_CORR);
        r->stale = bfec_rx_get_counter(rx[c], BFEC_CNT_STALE);
        r->refused = bfec_rx_get_counter(rx[c], BFEC_CNT_REFUSED);
        r->unreplayed = bfec_rx_get_counter(rx[c], BFEC_CNT_UNREPLAYED);
        r->overflow = bfec_rx_get_counter(rx[c], BFEC_CNT_QUEUE_OVERFLOW);
        r->stale_unexpected = bfec_rx_window_count(rx[c])->stale_unexpected;
        r->losses = (long)bfec_rx_get_counter(rx[c], BFEC_CNT_LOSSES);
        bfec_rx_free(rx[c]);
    }
    if (write(fd, &res, sizeof(res)) != (ssize_t)sizeof(res))
        exit(2);
}

static void add_result(void *sum_bytes, const void *part_bytes)
{
    point_result_t *sum = sum_bytes;
    const point_result_t *part = part_bytes;

    sum->pre_errors += part->pre_errors;
    sum->pre_bits += part->pre_bits;
    for (int c = 0; c < CHAINS; c++) {
        chain_result_t *a = &sum->chain[c];
        const chain_result_t *b = &part->chain[c];
        a->frames += b->frames;
        a->bit_errors += b->bit_errors;
        a->error_frames += b->error_frames;
        a->flagged += b->flagged;
        a->silent += b->silent;
        a->false_flags += b->false_flags;
        a->inner_corr += b->inner_corr;
        a->sc_flips += b->sc_flips;
        a->vetoes += b->vetoes;
        a->outer_corr += b->outer_corr;
        a->stale += b->stale;
        a->refused += b->refused;
        a->unreplayed += b->unreplayed;
        a->overflow += b->overflow;
        a->stale_unexpected += b->stale_unexpected;
        a->losses += b->losses;
    }
}

/* All jobs of one point in parallel processes. */
static int run_point(point_result_t *sum)
{
    return bfec_run_jobs(opt.jobs, opt.frames, sizeof(*sum), run_worker, add_result, sum);
}

static double snr_db(double pre_ber)
{
    double sigma = bfec_chan_sigma(pre_ber);
    return 10.0 * log10(1.0 / (2.0 * sigma * sigma));
}

/* Es/N0 at which post-FEC BER crosses target, by log-linear interpolation. */
/* A point without errors counts as half an error, to keep the logarithm finite. */
static double crossing(const double *snr, const double *ber, int count, double target)
{
    double floor_ber = 0.5 / ((double)opt.frames * BFEC_PAYLOAD_BITS);
    for (int i = 0; i + 1 < count; i++) {
        double a = log10(ber[i] > 0 ? ber[i] : floor_ber);
        double b = log10(ber[i + 1] > 0 ? ber[i + 1] : floor_ber);
        double t = log10(target);
        if ((a >= t && b < t) || (a < t && b >= t))
            return snr[i] + (snr[i + 1] - snr[i]) * (t - a) / (b - a);
    }
    return NAN;
}

static void usage(void)
{
    fprintf(stderr, "usage: bfec_perf [-n FRAMES] [-j JOBS] [-s SEED] [-q SCALE] [-I] [-i] "
                    "[-F] [-c MAX_SILENT] [-t MAX_POST_BER] [-P] [-e] [-r REL_THRESH] POINT...\n"
                    "points are pre-FEC BERs, or Es/N0 in dB with -e\n");
    exit(2);
}

int main(int argc, char **argv)
{
    double points[MAX_POINTS];
    int point_count = 0;
    long max_silent = -1;
    int c;

    int snr_points = 0;
    double ber_limit = -1.0;
    int verdict = 0;

    while ((c = getopt(argc, argv, "n:j:s:q:IiFc:et:Pr:")) != -1) {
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
        case 'q':
            bfec_chan_set_scale(atof(optarg));
            break;
        case 'I':
            opt.exact = 0;
            break;
        case 'i':
            opt.impair = 1;
            break;
        case 'F':
            opt.use_float = 0;
            break;
        case 'c':
            max_silent = atol(optarg);
            break;
        case 'e':
            snr_points = 1;
            break;
        case 't':
            ber_limit = atof(optarg);
            break;
        case 'P':
            verdict = 1;
            break;
        case 'r':
            opt.rel_thresh = atoi(optarg);
            break;
        default:
            usage();
        }
    }
    for (int i = optind; i < argc && point_count < MAX_POINTS; i++) {
        double x = atof(argv[i]);
        if (snr_points)
            x = bfec_chan_pre_ber(sqrt(1.0 / (2.0 * pow(10.0, x / 10.0))));
        points[point_count++] = x;
    }
    if (!point_count || opt.jobs < 1 || opt.jobs > MAX_JOBS || opt.frames < opt.jobs)
        usage();

    if (opt.rel_thresh < 0) {
        bfec_rx_cfg_t cfg;
        bfec_rx_cfg_default(&cfg);
        opt.rel_thresh = cfg.rel_thresh;
    }
    printf("frames per point %ld (each job adds %d lead-in and %d run-out frames), %d jobs, "
           "seed %lu, quantizer %.2f steps per unit amplitude, rel_thresh %d, window %s%s\n",
           opt.frames, WARM_FRAMES, COOL_FRAMES, opt.jobs, opt.seed, bfec_chan_get_scale(), opt.rel_thresh,
           opt.exact ? "exact" : "idealized", opt.impair ? ", burst and erasure per frame" : "");
    printf("%-9s %-6s %-9s %-5s %-6s %-9s %-6s %-7s %-6s %-6s %-9s %-6s %-6s %-7s %-7s %-5s %4s\n",
           "pre-BER", "Es/N0", "measured", "chain", "frames", "post-BER", "errfr", "flagged",
           "silent", "false", "staircase", "veto", "outer", "stale", "refused", "unrep", "secs");

    double snr[MAX_POINTS];
    double ber[CHAINS][MAX_POINTS];
    long total_silent = 0;
    int failed = 0;

    for (int p = 0; p < point_count; p++) {
        point_result_t r;
        time_t start = time(NULL);
        opt.pre_ber = points[p];
        if (run_point(&r)) {
            printf("point %.3e: a job failed\n", points[p]);
            failed = 1;
            continue;
        }
        long secs = (long)(time(NULL) - start);
        snr[p] = snr_db(points[p]);
        for (int ch = 0; ch < CHAINS; ch++) {
            chain_result_t *cr = &r.chain[ch];
            if (ch == CHAIN_FLOAT && !opt.use_float)
                continue;
            double post = cr->frames ? (double)cr->bit_errors / ((double)cr->frames * BFEC_PAYLOAD_BITS)
                                     : NAN;
            ber[ch][p] = post;
            total_silent += cr->silent;
            if (ber_limit >= 0 && !(post <= ber_limit)) {
                printf("          %s chain: post-FEC BER %.3e above the limit %.1e\n",
                       chain_name[ch], post, ber_limit);
                failed = 1;
            }
            printf("%-9.3e %-6.3f %-9.3e %-5s %-6ld %-9.3e %-6ld %-7ld %-6ld %-6ld %-9lld %-6lld "
                   "%-6lld %-7lld %-7lld %-5lld %4ld\n",
                   points[p], snr[p], (double)r.pre_errors / (double)r.pre_bits, chain_name[ch],
                   cr->frames, post, cr->error_frames, cr->flagged, cr->silent, cr->false_flags,
                   cr->sc_flips, cr->vetoes, cr->outer_corr, cr->stale, cr->refused, cr->unreplayed,
                   secs);
            if (cr->overflow || cr->stale_unexpected) {
                printf("          %s chain: %lld delta queue overflows, %lld stale decodes outside "
                       "the second half\n",
                       chain_name[ch], cr->overflow, cr->stale_unexpected);
                failed = 1;
            }
            if (cr->losses)
                printf("          %s chain lost lock %ld times\n", chain_name[ch], cr->losses);
            if (cr->frames != opt.frames) {
                printf("          %s chain counted %ld frames, expected %ld\n", chain_name[ch],
                       cr->frames, opt.frames);
                failed = 1;
            }
        }
        fflush(stdout);
    }

    if (opt.use_float && point_count > 1 && !opt.impair) {
        double fixed_x = crossing(snr, ber[CHAIN_FIXED], point_count, 1e-5);
        double float_x = crossing(snr, ber[CHAIN_FLOAT], point_count, 1e-5);
        printf("Es/N0 at post-FEC BER 1e-5: fixed %.3f dB, float %.3f dB, fixed-point loss %.3f dB\n",
               fixed_x, float_x, fixed_x - float_x);
    }
    printf("silent failures over the run: %ld\n", total_silent);
    if (max_silent >= 0 && total_silent > max_silent) {
        printf("silent failures above the limit of %ld\n", max_silent);
        failed = 1;
    }
    if (verdict)
        printf(failed ? "TEST FAILED\n" : "TEST PASSED\n");
    return failed;
}
