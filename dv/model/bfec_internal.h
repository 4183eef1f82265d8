#ifndef BFEC_INTERNAL_H
#define BFEC_INTERNAL_H

#include <stdint.h>

#include "bfec_model.h"

/* FIELDS */
#define GF11_POLY 0x805u
#define GF11_ORDER 2047
#define GF14_POLY 0x4443u
#define GF14_ORDER 16383

/* GENERATORS, as in bfec_gf_pkg */
#define GEN_SC 0x26f8a6e7dULL
#define GEN_SC_DEG 33
#define GEN_OUTER 0x14274b322a225b3ULL
#define GEN_OUTER_DEG 56

/* FRAME LAYOUT */
#define HDR_BITS 256
#define HDR_MFC_LSB 128
#define HDR_STATUS_LSB 144
#define HDR_START_LSB 152
#define START_PATTERN 0xaaaau
#define START_MAX_MISMATCH 3
#define OUTER_PAR_COL 423
#define SC_PAR 33

extern const uint64_t bfec_align_word[2]; /* bits 63..0, then 127..64 */

extern uint16_t gf11_exp[2 * GF11_ORDER];
extern uint16_t gf11_log[GF11_ORDER + 1];
extern uint16_t gf14_exp[2 * GF14_ORDER];
extern uint16_t gf14_log[GF14_ORDER + 1];

void bfec_tables_init(void);

static inline unsigned gf11_mul(unsigned a, unsigned b)
{
    if (!a || !b)
        return 0;
    return gf11_exp[gf11_log[a] + gf11_log[b]];
}

static inline unsigned gf14_mul(unsigned a, unsigned b)
{
    if (!a || !b)
        return 0;
    return gf14_exp[gf14_log[a] + gf14_log[b]];
}

static inline int align_bit(int i)
{
    return (int)((bfec_align_word[i >> 6] >> (i & 63)) & 1);
}

/* Column of the staircase parity-check matrix for position p: {S5,S3,S1}. */
uint64_t bfec_sc_h(int p);

/* 1 for a payload bit of the block, 0 for header, outer parity and staircase parity */
int bfec_is_payload(int row, int col);

/* Scrambler sequence for one frame into out[244096]. */
void bfec_prbs_fill(int mfc, unsigned char *out);

/* Outer parity of one codeword (bits 0..15271 given), written into bits 15272..15327. */
void bfec_outer_parity(unsigned char *bits);

/* Line position of inner information bit k and of parity bit v. */
static inline int ldpc_info_line(int k)
{
    return k < 128 ? k : k + 32;
}

/* Inner code tables */
int bfec_ldpc_check_var(int check, int slot);
int bfec_ldpc_var_line(int v);
int bfec_ldpc_unsat(const signed char *llr);

/* Frame assembly */
void bfec_outer_gather(const unsigned char *block, int cw, unsigned char *bits);
void bfec_frame_build(int mfc, int status, int start, const unsigned char *payload,
                      unsigned char *block);
void bfec_block_to_line(const unsigned char *block, unsigned char *line);

/* PRNG and channel */
typedef struct {
    uint64_t s[4];
    double spare;
    int spare_valid;
} bfec_rng_t;

void bfec_rng_seed(bfec_rng_t *rng, uint64_t seed);
uint64_t bfec_rng_next(bfec_rng_t *rng);
double bfec_rng_uniform(bfec_rng_t *rng);
double bfec_rng_gauss(bfec_rng_t *rng);

#define BFEC_CHAN_SCALE 12.0 /* quantizer steps per unit BPSK amplitude */
double bfec_chan_sigma(double pre_ber);
double bfec_chan_pre_ber(double sigma);
void bfec_chan_set_scale(double scale);
double bfec_chan_get_scale(void);
signed char bfec_chan_quantize(double y);
void bfec_chan_awgn_soft(const unsigned char *line, int count, double pre_ber, bfec_rng_t *rng,
                         double *y);

/* STAIRCASE WINDOW */
#define WIN_SLOTS 8

typedef struct {
    long index;     /* window block index, set by the window */
    long seq;       /* released frame number */
    int sos;        /* first frame of a framer stream */
    int start_flag; /* header stream-start field read as set */
} bfec_block_info_t;

typedef void (*bfec_drain_fn)(void *ctx, const unsigned char *bits, const uint64_t *syn,
                              int chk_skip, const bfec_block_info_t *info);

typedef struct {
    long long blocks;
    long long absent_passes;
    long long passes;
    long long decodes;
    long long fails;
    long long vetoes;
    long long flips;
    long long stale;
    long long replays;
    long long unreplayed;
    long long refused;
    long long refused_oldest; /* refused decodes of set j-3 in pass j, never decoded again */
    long long refused_idle;   /* refused with nothing queued or in flight in any bank they touch */
    long long unrefused;      /* candidates the rule refuses, committed with the rule off */
    long long overflow; /* queue entries past the depth of four: a rule violation */
    long long dropped;  /* deltas lost past the model's spare queue room */
    long long queue_peak;
    long long stale_unexpected; /* stale decodes outside the second half */
} bfec_window_count_t;

typedef struct {
    unsigned char bits[WIN_SLOTS][BFEC_BLOCK_BITS];
    unsigned char rel[WIN_SLOTS][BFEC_BLOCK_BITS];
    long index[WIN_SLOTS];
    int present[WIN_SLOTS];
    int pushed[WIN_SLOTS];  /* the block arrived, whether or not drained since */
    int starts[WIN_SLOTS];
    int set_ok[WIN_SLOTS]; /* B(i-1) was held when B(i) arrived and B(i) starts no stream */
    bfec_block_info_t info[WIN_SLOTS];
    uint64_t syn[WIN_SLOTS][BFEC_ROWS];
    long syn_index[WIN_SLOTS];
    long newest;
    int exact;
    int refusal_off; /* commit refused candidates and let queues grow past four */
    bfec_window_count_t count;
    bfec_drain_fn drain;
    void *drain_ctx;
} bfec_window_t;

void bfec_window_init(bfec_window_t *win, bfec_drain_fn drain, void *ctx);
int bfec_window_set_valid(const bfec_window_t *win, long i);
void bfec_window_push(bfec_window_t *win, const unsigned char *bits, const unsigned char *rel,
                      int starts, const bfec_block_info_t *info);
void bfec_window_absent(bfec_window_t *win);
int bfec_window_held(const bfec_window_t *win);
void bfec_window_flush(bfec_window_t *win);
void bfec_window_pass_exact(bfec_window_t *win, long j);
int bfec_window_check(const bfec_window_t *win);
void bfec_window_inject(bfec_window_t *win, long i, int row, int col);

/* RECEIVER */
typedef struct {
    int fr_thresh;
    int n_lock;
    int n_loss;
    int rel_thresh;
    int n_burst;
} bfec_rx_cfg_t;

/* One frame after the inner decoder, before the burst rule. */
typedef struct {
    unsigned char hard[BFEC_BLOCK_BITS];
    unsigned char strong[BFEC_BLOCK_BITS]; /* posterior magnitude at or above the threshold */
    unsigned char unsat[1024];
    unsigned char sat_run[1024];  /* longest run of saturated LLRs, up to 15 */
    unsigned char sat_head[1024]; /* saturated run at the start in line order, up to 15 */
    unsigned char sat_tail[1024]; /* saturated run at the end, up to 15 */
    int sos;
    long seq;
    long long inner_corr;
} bfec_soft_frame_t;

typedef struct {
    long seq;
    int sos;
    int start_flag;
    int chk_skip;
    int tuser;
    unsigned outer_fail; /* bit m: codeword m uncorrectable */
    unsigned outer_many; /* bit m: codeword m needed more than two corrections */
    int outer_count[BFEC_OUTER_CW];
    int consistency_fail;
    int align_fail;
    int mfc;
    int status;
} bfec_frame_result_t;

typedef struct bfec_rx bfec_rx_t;

void bfec_rx_cfg_default(bfec_rx_cfg_t *cfg);
bfec_rx_t *bfec_rx_new(const bfec_rx_cfg_t *cfg);
void bfec_rx_init(bfec_rx_t *rx, const bfec_rx_cfg_t *cfg);
void bfec_rx_free(bfec_rx_t *rx);
void bfec_rx_set_exact(bfec_rx_t *rx, int exact);
void bfec_rx_set_refusal(bfec_rx_t *rx, int enable);
long long bfec_rx_get_counter(const bfec_rx_t *rx, int id);
void bfec_rx_decode_frame(bfec_rx_t *rx, const signed char *llr, int sos, bfec_soft_frame_t *f);
void bfec_rx_soft_frame(bfec_rx_t *rx, const bfec_soft_frame_t *frame);
void bfec_rx_end_stream(bfec_rx_t *rx);
void bfec_rx_word(bfec_rx_t *rx, const signed char *llr);
void bfec_rx_flush(bfec_rx_t *rx);
int bfec_rx_frames_ready(const bfec_rx_t *rx);
int bfec_rx_take(bfec_rx_t *rx, unsigned char *payload, bfec_frame_result_t *result);
int bfec_rx_take_beat(bfec_rx_t *rx, unsigned int *data, int *last, int *tuser);
int bfec_rx_framer_state(const bfec_rx_t *rx, int *offset, int *polarity);
int bfec_rx_rel_thresh(const bfec_rx_t *rx);
const bfec_window_count_t *bfec_rx_window_count(const bfec_rx_t *rx);
long bfec_rx_next_seq(bfec_rx_t *rx);

/* BURST RULE: saturated runs of one codeword's channel LLRs in line order, and the marks of a
   frame given the codewords on either side of it. */
#define BFEC_SAT_LLR 15 /* an LLR of at least this magnitude is saturated */
#define BFEC_SAT_RUN_MAX 15
#define BFEC_UNSAT_HEAVY 20 /* unsatisfied checks that mark a codeword and its neighbours */

typedef struct {
    int run;   /* saturated run at the shared boundary, 0 when there is no neighbour */
    int heavy; /* the neighbour fails at least BFEC_UNSAT_HEAVY checks */
} bfec_burst_edge_t;

void bfec_burst_runs(const unsigned char *sat, unsigned char *run, unsigned char *head,
                     unsigned char *tail);
void bfec_burst_marks(const bfec_soft_frame_t *f, const bfec_burst_edge_t *prev,
                      const bfec_burst_edge_t *next, int n_burst, unsigned char *mark);

/* FLOATING-POINT INNER DECODER */
void bfec_ldpc_decode_float(const double *llr, double *post, unsigned char *ch_sign, int *unsat);
void bfec_rx_decode_frame_float(bfec_rx_t *rx, const double *llr, int sos, bfec_soft_frame_t *f);

#endif
