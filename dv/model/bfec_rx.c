#include <stdlib.h>
#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

#define RING_WORDS 1024
#define FR_HUNT 0
#define FR_PRESYNC 1
#define FR_LOCK 2
#define MAX_RELEASED 8

typedef struct out_frame {
    struct out_frame *next;
    bfec_frame_result_t result;
    unsigned char payload[BFEC_PAYLOAD_BITS];
} out_frame_t;

typedef struct {
    long start;  /* valid word that holds the alignment word */
    int offset;
    int polarity;
    int sos;
} release_t;

struct bfec_rx {
    bfec_rx_cfg_t cfg;
    int exact;  /* cycle-exact window schedule */
    int refusal_off;
    long long count[BFEC_RX_COUNTERS];

    /* framer */
    signed char (*ring)[BFEC_LANES];
    long words;
    int state;
    int offset;
    int polarity;
    int hits;
    int misses;
    long next_check;
    int stream_open;
    release_t released[MAX_RELEASED];
    int released_count;

    /* handoff: the last frame waits for the first codeword of the next */
    bfec_soft_frame_t *soft[2];
    int soft_pending;
    bfec_burst_edge_t prev_edge;  /* last codeword before the pending frame */
    long seq;

    /* window and output */
    bfec_window_t *win;
    int prev_corr_count;
    long prev_corr_index;
    int prev_corr_row[BFEC_OUTER_CW * 4];
    int prev_corr_col[BFEC_OUTER_CW * 4];
    int last_mfc;
    out_frame_t *out_head;
    out_frame_t *out_tail;
    int out_frames;
    int beat;
};

static void rx_drain(void *ctx, const unsigned char *bits, const uint64_t *syn, int chk_skip,
                     const bfec_block_info_t *info);

/* SETUP */

void bfec_rx_cfg_default(bfec_rx_cfg_t *cfg)
{
    cfg->fr_thresh = 24;
    cfg->n_lock = 2;
    cfg->n_loss = 4;
    cfg->rel_thresh = 24;
    cfg->n_burst = 10;
}

static void out_clear(bfec_rx_t *rx)
{
    while (rx->out_head) {
        out_frame_t *f = rx->out_head;
        rx->out_head = f->next;
        free(f);
    }
    rx->out_tail = NULL;
    rx->out_frames = 0;
    rx->beat = 0;
}

void bfec_rx_init(bfec_rx_t *rx, const bfec_rx_cfg_t *cfg)
{
    bfec_window_t *win = rx->win;
    signed char (*ring)[BFEC_LANES] = rx->ring;
    bfec_soft_frame_t *soft0 = rx->soft[0];
    bfec_soft_frame_t *soft1 = rx->soft[1];
    int exact = rx->exact;
    int refusal_off = rx->refusal_off;

    out_clear(rx);
    memset(rx, 0, sizeof(*rx));
    rx->win = win;
    rx->ring = ring;
    rx->soft[0] = soft0;
    rx->soft[1] = soft1;
    rx->cfg = *cfg;
    rx->prev_corr_index = -100;
    rx->exact = exact;
    rx->refusal_off = refusal_off;
    bfec_window_init(rx->win, rx_drain, rx);
    rx->win->exact = exact;
    rx->win->refusal_off = refusal_off;
}

bfec_rx_t *bfec_rx_new(const bfec_rx_cfg_t *cfg)
{
    bfec_rx_t *rx = calloc(1, sizeof(*rx));
    rx->exact = 1;
    rx->win = malloc(sizeof(*rx->win));
    rx->ring = malloc(sizeof(signed char[RING_WORDS][BFEC_LANES]));
    rx->soft[0] = malloc(sizeof(bfec_soft_frame_t));
    rx->soft[1] = malloc(sizeof(bfec_soft_frame_t));
    bfec_rx_init(rx, cfg);
    return rx;
}

void bfec_rx_free(bfec_rx_t *rx)
{
    out_clear(rx);
    free(rx->win);
    free(rx->ring);
    free(rx->soft[0]);
    free(rx->soft[1]);
    free(rx);
}

void bfec_rx_set_exact(bfec_rx_t *rx, int exact)
{
    rx->exact = exact;
    rx->win->exact = exact;
}

/* Off is a measurement aid only. The design always applies the rule. */
void bfec_rx_set_refusal(bfec_rx_t *rx, int enable)
{
    rx->refusal_off = !enable;
    rx->win->refusal_off = !enable;
}

long long bfec_rx_get_counter(const bfec_rx_t *rx, int id)
{
    const bfec_window_count_t *w = &rx->win->count;
    switch (id) {
    case BFEC_CNT_SC_FLIPS:
        return w->flips;
    case BFEC_CNT_VETOES:
        return w->vetoes;
    case BFEC_CNT_SC_FAILS:
        return w->fails;
    case BFEC_CNT_STALE:
        return w->stale;
    case BFEC_CNT_REPLAYS:
        return w->replays;
    case BFEC_CNT_UNREPLAYED:
        return w->unreplayed;
    case BFEC_CNT_REFUSED:
        return w->refused;
    case BFEC_CNT_ABSENT_PASSES:
        return w->absent_passes;
    case BFEC_CNT_QUEUE_OVERFLOW:
        return w->overflow;
    default:
        return id >= 0 && id < BFEC_RX_COUNTERS ? rx->count[id] : -1;
    }
}

const bfec_window_count_t *bfec_rx_window_count(const bfec_rx_t *rx)
{
    return &rx->win->count;
}

int bfec_rx_rel_thresh(const bfec_rx_t *rx)
{
    return rx->cfg.rel_thresh;
}

long bfec_rx_next_seq(bfec_rx_t *rx)
{
    return rx->seq++;
}

/* HANDOFF */

static int start_field_set(const unsigned char *hard)
{
    int diff = 0;
    for (int i = 0; i < 16; i++)
        diff += hard[HDR_START_LSB + i] != ((START_PATTERN >> i) & 1);
    return diff <= START_MAX_MISMATCH;
}

void bfec_burst_runs(const unsigned char *sat, unsigned char *run, unsigned char *head,
                     unsigned char *tail)
{
    int longest = 0;
    int current = 0;
    int start = -1;

    for (int n = 0; n < BFEC_INNER_N; n++) {
        if (sat[n]) {
            current++;
            if (current > longest)
                longest = current;
        } else {
            if (start < 0)
                start = n;
            current = 0;
        }
    }
    if (start < 0)
        start = BFEC_INNER_N;
    *run = (unsigned char)(longest < BFEC_SAT_RUN_MAX ? longest : BFEC_SAT_RUN_MAX);
    *head = (unsigned char)(start < BFEC_SAT_RUN_MAX ? start : BFEC_SAT_RUN_MAX);
    *tail = (unsigned char)(current < BFEC_SAT_RUN_MAX ? current : BFEC_SAT_RUN_MAX);
}

/* Runs that meet at a codeword boundary. */
static int burst_join(int tail, int head, int n_burst)
{
    return tail > 0 && head > 0 && tail + head >= n_burst;
}

void bfec_burst_marks(const bfec_soft_frame_t *f, const bfec_burst_edge_t *prev,
                      const bfec_burst_edge_t *next, int n_burst, unsigned char *mark)
{
    for (int c = 0; c < 1024; c++) {
        int before = c > 0 ? f->sat_tail[c - 1] : prev->run;
        int after = c < 1023 ? f->sat_head[c + 1] : next->run;
        int heavy = f->unsat[c] >= BFEC_UNSAT_HEAVY;
        heavy |= c > 0 ? f->unsat[c - 1] >= BFEC_UNSAT_HEAVY : prev->heavy;
        heavy |= c < 1023 ? f->unsat[c + 1] >= BFEC_UNSAT_HEAVY : next->heavy;
        if (n_burst == 0)
            mark[c] = 1;
        else if (n_burst > BFEC_SAT_RUN_MAX)
            mark[c] = (unsigned char)heavy;
        else
            mark[c] = heavy || f->sat_run[c] >= n_burst ||
                      burst_join(before, f->sat_head[c], n_burst) ||
                      burst_join(f->sat_tail[c], after, n_burst);
    }
}

/* A stream edge counts as a full saturated run, so a burst across it marks the side released. */
static void edge_stream(bfec_burst_edge_t *edge)
{
    edge->run = BFEC_SAT_RUN_MAX;
    edge->heavy = 0;
}

/* Reliability with the burst rule, then the block goes to the window. */
static void handoff_finish(bfec_rx_t *rx, const bfec_soft_frame_t *next)
{
    bfec_soft_frame_t *f = rx->soft[0];
    static _Thread_local unsigned char rel[BFEC_BLOCK_BITS];
    unsigned char mark[1024];
    bfec_burst_edge_t next_edge;

    edge_stream(&next_edge);
    if (next) {
        next_edge.run = next->sat_head[0];
        next_edge.heavy = next->unsat[0] >= BFEC_UNSAT_HEAVY;
    }
    bfec_burst_marks(f, &rx->prev_edge, &next_edge, rx->cfg.n_burst, mark);
    memset(rel, 0, sizeof(rel));
    for (int c = 0; c < 1024; c++) {
        if (mark[c]) {
            rx->count[BFEC_CNT_BURST_CW]++;
            continue;
        }
        int base = BFEC_COLS * (c / 2) + 256 * (c % 2);
        for (int k = 0; k < BFEC_INNER_K; k++)
            rel[base + k] = f->strong[base + k];
    }

    bfec_block_info_t info;
    info.index = 0;
    info.seq = f->seq;
    info.sos = f->sos;
    info.start_flag = start_field_set(f->hard);
    rx->count[BFEC_CNT_START_FLAGS] += info.start_flag;
    rx->prev_edge.run = f->sat_tail[1023];
    rx->prev_edge.heavy = f->unsat[1023] >= BFEC_UNSAT_HEAVY;
    rx->soft_pending = 0;
    bfec_window_push(rx->win, f->hard, rel, info.sos || info.start_flag, &info);
}

/* A decoded frame enters the handoff; the one before it can now finish. */
void bfec_rx_soft_frame(bfec_rx_t *rx, const bfec_soft_frame_t *frame)
{
    if (frame->sos) {
        if (rx->soft_pending)
            handoff_finish(rx, NULL);
        edge_stream(&rx->prev_edge);
    } else if (rx->soft_pending) {
        handoff_finish(rx, frame);
    }
    memcpy(rx->soft[0], frame, sizeof(*frame));
    rx->soft_pending = 1;
    rx->count[BFEC_CNT_FRAMES_IN]++;
    rx->count[BFEC_CNT_INNER_CORR] += frame->inner_corr;
}

/* The stream has ended: finish the last frame and let the window slide out. */
void bfec_rx_end_stream(bfec_rx_t *rx)
{
    if (rx->soft_pending)
        handoff_finish(rx, NULL);
    edge_stream(&rx->prev_edge);
    bfec_window_flush(rx->win);
}

/* Fixed-point inner decoding of one frame-aligned frame. */
void bfec_rx_decode_frame(bfec_rx_t *rx, const signed char *llr, int sos, bfec_soft_frame_t *f)
{
    signed char post[BFEC_INNER_K];
    unsigned char ch_sign[BFEC_INNER_K];
    int threshold = rx->cfg.rel_thresh;

    f->sos = sos;
    f->seq = rx->seq++;
    f->inner_corr = 0;
    memset(f->hard, 0, sizeof(f->hard));
    for (int c = 0; c < 1024; c++) {
        int unsat;
        const signed char *cw = llr + BFEC_INNER_N * c;
        int base = BFEC_COLS * (c / 2) + 256 * (c % 2);
        unsigned char sat[BFEC_INNER_N];
        bfec_ldpc_decode(cw, post, ch_sign, &unsat);
        f->unsat[c] = (unsigned char)unsat;
        for (int n = 0; n < BFEC_INNER_N; n++)
            sat[n] = cw[n] >= BFEC_SAT_LLR || cw[n] <= -BFEC_SAT_LLR;
        bfec_burst_runs(sat, &f->sat_run[c], &f->sat_head[c], &f->sat_tail[c]);
        for (int k = 0; k < BFEC_INNER_K; k++) {
            int hard = post[k] < 0;
            int mag = post[k] < 0 ? -post[k] : post[k];
            f->hard[base + k] = (unsigned char)hard;
            f->strong[base + k] = mag >= threshold;
            f->inner_corr += hard != ch_sign[k];
        }
    }
}

/* OUTPUT STAGE */

static void out_push(bfec_rx_t *rx, out_frame_t *f)
{
    f->next = NULL;
    if (rx->out_tail)
        rx->out_tail->next = f;
    else
        rx->out_head = f;
    rx->out_tail = f;
    rx->out_frames++;
}

static void rx_drain(void *ctx, const unsigned char *bits, const uint64_t *syn, int chk_skip,
                     const bfec_block_info_t *info)
{
    bfec_rx_t *rx = ctx;
    static _Thread_local unsigned char block[BFEC_BLOCK_BITS];
    static _Thread_local unsigned char cw_bits[BFEC_OUTER_N];
    static _Thread_local unsigned char prbs[BFEC_PAYLOAD_BITS];
    uint64_t row_syn[BFEC_ROWS];
    int corr_row[BFEC_OUTER_CW * 4];
    int corr_col[BFEC_OUTER_CW * 4];
    int corr_count = 0;
    out_frame_t *out = malloc(sizeof(*out));
    bfec_frame_result_t *res = &out->result;

    memset(res, 0, sizeof(*res));
    memcpy(block, bits, BFEC_BLOCK_BITS);
    memcpy(row_syn, syn, sizeof(row_syn));
    res->seq = info->seq;
    res->sos = info->sos;
    res->start_flag = info->start_flag;
    res->chk_skip = chk_skip;

    /* outer decoding */
    for (int m = 0; m < BFEC_OUTER_CW; m++) {
        int s[4];
        int pos[4];
        bfec_outer_gather(block, m, cw_bits);
        bfec_outer_syndromes(cw_bits, s);
        int count = bfec_outer_decode(s, pos);
        res->outer_count[m] = count;
        if (count < 0) {
            res->outer_fail |= 1u << m;
            rx->count[BFEC_CNT_OUTER_LONG] += bfec_outer_length(s) > 4;
            continue;
        }
        if (count > 2)
            res->outer_many |= 1u << m;
        for (int k = 0; k < count; k++) {
            int row = 32 * m + pos[k] / BFEC_INFO_COLS;
            int col = pos[k] % BFEC_INFO_COLS;
            block[BFEC_COLS * row + col] ^= 1;
            corr_row[corr_count] = row;
            corr_col[corr_count] = col;
            corr_count++;
        }
        rx->count[BFEC_CNT_OUTER_CORR] += count;
    }

    /* row-code consistency */
    if (!chk_skip) {
        for (int k = 0; k < corr_count; k++)
            row_syn[corr_row[k]] ^= bfec_sc_h(512 + corr_col[k]);
        if (rx->prev_corr_index == info->index - 1)
            for (int k = 0; k < rx->prev_corr_count; k++)
                row_syn[rx->prev_corr_col[k]] ^= bfec_sc_h(rx->prev_corr_row[k]);
        for (int r = 0; r < BFEC_ROWS; r++)
            if (row_syn[r]) {
                res->consistency_fail = 1;
                break;
            }
    }
    rx->prev_corr_index = info->index;
    rx->prev_corr_count = corr_count;
    memcpy(rx->prev_corr_row, corr_row, sizeof(corr_row));
    memcpy(rx->prev_corr_col, corr_col, sizeof(corr_col));

    /* header */
    for (int i = 0; i < 128; i++)
        res->align_fail |= block[i] != align_bit(i);
    int mfc = 0;
    for (int i = 0; i < 16; i++)
        mfc |= block[HDR_MFC_LSB + i] << i;
    int status = 0;
    for (int i = 0; i < 8; i++)
        status |= block[HDR_STATUS_LSB + i] << i;
    /* the received copy serves only the first frame after reset */
    if ((res->outer_fail & 1) && rx->count[BFEC_CNT_FRAMES_OUT] > 0)
        mfc = (rx->last_mfc + 1) & 0xffff;
    rx->last_mfc = mfc;
    res->mfc = mfc;
    res->status = status;

    res->tuser = res->outer_fail != 0 || res->consistency_fail || res->align_fail ||
                 (chk_skip && res->outer_many != 0);

    /* descrambled payload */
    bfec_prbs_fill(mfc, prbs);
    int n = 0;
    for (int r = 0; r < BFEC_ROWS; r++)
        for (int c = 0; c < BFEC_INFO_COLS; c++)
            if (bfec_is_payload(r, c)) {
                out->payload[n] = block[BFEC_COLS * r + c] ^ prbs[n];
                n++;
            }

    rx->count[BFEC_CNT_FRAMES_OUT]++;
    rx->count[BFEC_CNT_UNCORRECTABLE] += res->tuser;
    rx->count[BFEC_CNT_OUTER_FAIL_CW] += __builtin_popcount(res->outer_fail);
    rx->count[BFEC_CNT_CONSISTENCY_FAIL] += res->consistency_fail;
    out_push(rx, out);
}

int bfec_rx_frames_ready(const bfec_rx_t *rx)
{
    return rx->out_frames;
}

int bfec_rx_take(bfec_rx_t *rx, unsigned char *payload, bfec_frame_result_t *result)
{
    out_frame_t *f = rx->out_head;
    if (!f)
        return 0;
    if (payload)
        memcpy(payload, f->payload, BFEC_PAYLOAD_BITS);
    if (result)
        *result = f->result;
    rx->out_head = f->next;
    if (!rx->out_head)
        rx->out_tail = NULL;
    rx->out_frames--;
    rx->beat = 0;
    free(f);
    return 1;
}

/* One beat of the head frame as 32-bit words, bit 0 of word 0 first. */
int bfec_rx_take_beat(bfec_rx_t *rx, unsigned int *data, int *last, int *tuser)
{
    out_frame_t *f = rx->out_head;
    if (!f)
        return 0;
    int base = BFEC_BEAT_BITS * rx->beat;
    for (int w = 0; w < 32; w++) {
        unsigned int word = 0;
        for (int b = 0; b < 32; b++) {
            int n = base + 32 * w + b;
            if (n < BFEC_PAYLOAD_BITS && f->payload[n])
                word |= 1u << b;
        }
        data[w] = word;
    }
    *last = rx->beat == BFEC_BEATS - 1;
    *tuser = *last ? f->result.tuser : 0;
    if (*last)
        bfec_rx_take(rx, NULL, NULL);
    else
        rx->beat++;
    return 1;
}

/* FRAMER */

static const signed char *ring_word(const bfec_rx_t *rx, long w)
{
    return rx->ring[w % RING_WORDS];
}

/* Hard decisions of words w and w + 1 packed into 37 64-bit words. */
static void pack_signs(const bfec_rx_t *rx, long w, uint64_t *packed)
{
    memset(packed, 0, 37 * sizeof(uint64_t));
    const signed char *a = ring_word(rx, w);
    const signed char *b = ring_word(rx, w + 1);
    for (int l = 0; l < BFEC_LANES; l++) {
        if (a[l] < 0)
            packed[l >> 6] |= 1ULL << (l & 63);
        if (b[l] < 0)
            packed[(l + BFEC_LANES) >> 6] |= 1ULL << ((l + BFEC_LANES) & 63);
    }
}

static uint64_t bits_at(const uint64_t *packed, int pos)
{
    int w = pos >> 6;
    int s = pos & 63;
    return s ? (packed[w] >> s) | (packed[w + 1] << (64 - s)) : packed[w];
}

static int mismatches(const uint64_t *packed, int offset)
{
    return __builtin_popcountll(bits_at(packed, offset) ^ bfec_align_word[0]) +
           __builtin_popcountll(bits_at(packed, offset + 64) ^ bfec_align_word[1]);
}

static signed char negate_llr(signed char x)
{
    return x == -16 ? 15 : (signed char)-x;
}

/* Frame-aligned word t of a frame, in the frame's polarity. */
static void aligned_word(const bfec_rx_t *rx, long start, int offset, int polarity, int t,
                         signed char *out)
{
    const signed char *a = ring_word(rx, start + t);
    const signed char *b = ring_word(rx, start + t + 1);
    for (int l = 0; l < BFEC_LANES; l++) {
        int src = offset + l;
        signed char x = src < BFEC_LANES ? a[src] : b[src - BFEC_LANES];
        out[l] = polarity ? negate_llr(x) : x;
    }
}

/* Zero bits of the header (row 0 columns 168..255) that read as 1 at a hunt candidate. */
#define FR_ZERO_LINE 200
#define FR_ZERO_BITS 88
#define FR_ZERO_LIMIT 22

static int zero_field_ones(const bfec_rx_t *rx, long w, int offset, int polarity)
{
    const signed char *a = ring_word(rx, w);
    const signed char *b = ring_word(rx, w + 1);
    int ones = 0;
    for (int i = 0; i < FR_ZERO_BITS; i++) {
        int src = offset + FR_ZERO_LINE + i;
        signed char x = src < BFEC_LANES ? a[src] : b[src - BFEC_LANES];
        ones += polarity ? x > 0 : x < 0;
    }
    return ones;
}

static void release(bfec_rx_t *rx, long start, int sos)
{
    release_t *r = &rx->released[rx->released_count++];
    r->start = start;
    r->offset = rx->offset;
    r->polarity = rx->polarity;
    r->sos = sos;
    rx->count[BFEC_CNT_FRAMES_RELEASED]++;
}

static void lose_lock(bfec_rx_t *rx)
{
    rx->state = FR_HUNT;
    rx->count[BFEC_CNT_LOSSES]++;
    rx->stream_open = 0;
}

static void framer_step(bfec_rx_t *rx, long w)
{
    static _Thread_local uint64_t packed[37];
    int t = rx->cfg.fr_thresh;

    if (rx->state == FR_HUNT) {
        pack_signs(rx, w, packed);
        for (int o = 0; o < BFEC_LANES; o++) {
            int miss = mismatches(packed, o);
            if (miss > t && miss < 128 - t)
                continue;
            /* only the lowest hit of each group of 32 offsets is a candidate */
            if (zero_field_ones(rx, w, o, miss > t) > FR_ZERO_LIMIT) {
                o |= 31;
                continue;
            }
            rx->offset = o;
            rx->polarity = miss > t;
            rx->hits = 1;
            rx->next_check = w + BFEC_FRAME_WORDS;
            rx->state = FR_PRESYNC;
            if (rx->hits >= rx->cfg.n_lock) {
                rx->state = FR_LOCK;
                rx->misses = 0;
                rx->count[BFEC_CNT_LOCKS]++;
                rx->stream_open = 1;
                release(rx, w, 1);
            }
            return;
        }
        return;
    }
    if (w != rx->next_check)
        return;

    pack_signs(rx, w, packed);
    int miss = mismatches(packed, rx->offset);
    int normal = rx->polarity ? miss >= 128 - t : miss <= t;
    int inverted = rx->polarity ? miss <= t : miss >= 128 - t;
    rx->next_check = w + BFEC_FRAME_WORDS;

    if (rx->state == FR_PRESYNC) {
        if (!normal) {
            rx->state = FR_HUNT;
            return;
        }
        if (++rx->hits >= rx->cfg.n_lock) {
            rx->state = FR_LOCK;
            rx->misses = 0;
            rx->count[BFEC_CNT_LOCKS]++;
            rx->stream_open = 1;
            release(rx, w, 1);
        }
        return;
    }

    if (normal) {
        rx->misses = 0;
        release(rx, w, 0);
        return;
    }
    if (inverted) {
        signed char first[BFEC_LANES];
        aligned_word(rx, w, rx->offset, rx->polarity, 0, first);
        int unsat = 0;
        for (int c = 1; c < 4; c++)
            unsat += bfec_ldpc_unsat(first + BFEC_INNER_N * c);
        if (unsat > 48) {
            rx->polarity ^= 1;
            rx->misses = 0;
            rx->count[BFEC_CNT_SLIPS]++;
            release(rx, w, 0);
            return;
        }
    }
    if (++rx->misses >= rx->cfg.n_loss) {
        lose_lock(rx);
        return;
    }
    release(rx, w, 0);
}

/* Frames whose words have all arrived go through the inner decoder. */
static void process_released(bfec_rx_t *rx)
{
    static _Thread_local signed char frame[BFEC_LINE_BITS];
    int done = 0;

    while (done < rx->released_count) {
        release_t *r = &rx->released[done];
        long last = r->start + BFEC_FRAME_WORDS - (r->offset ? 0 : 1);
        if (last >= rx->words)
            break;
        for (int t = 0; t < BFEC_FRAME_WORDS; t++)
            aligned_word(rx, r->start, r->offset, r->polarity, t, frame + BFEC_LANES * t);
        bfec_rx_decode_frame(rx, frame, r->sos, rx->soft[1]);
        bfec_rx_soft_frame(rx, rx->soft[1]);
        done++;
    }
    memmove(rx->released, rx->released + done, (rx->released_count - done) * sizeof(release_t));
    rx->released_count -= done;
}

void bfec_rx_word(bfec_rx_t *rx, const signed char *llr)
{
    memcpy(rx->ring[rx->words % RING_WORDS], llr, BFEC_LANES);
    rx->words++;
    rx->count[BFEC_CNT_WORDS]++;
    process_released(rx);
    if (rx->words < 2)
        return;

    int was_open = rx->stream_open;
    framer_step(rx, rx->words - 2);
    if (was_open && !rx->stream_open)
        bfec_rx_end_stream(rx);
    process_released(rx);
}

void bfec_rx_flush(bfec_rx_t *rx)
{
    bfec_rx_end_stream(rx);
}

int bfec_rx_framer_state(const bfec_rx_t *rx, int *offset, int *polarity)
{
    if (offset)
        *offset = rx->offset;
    if (polarity)
        *polarity = rx->polarity;
    return rx->state;
}

/* DPI INSTANCE */

static bfec_rx_t *dpi_rx;

static bfec_rx_t *dpi_instance(void)
{
    if (!dpi_rx) {
        bfec_rx_cfg_t cfg;
        bfec_rx_cfg_default(&cfg);
        dpi_rx = bfec_rx_new(&cfg);
    }
    return dpi_rx;
}

void bfec_rx_reset(void)
{
    bfec_rx_cfg_t cfg;
    bfec_rx_cfg_default(&cfg);
    bfec_rx_init(dpi_instance(), &cfg);
}

void bfec_rx_config(int fr_thresh, int n_lock, int n_loss, int rel_thresh, int n_burst)
{
    bfec_rx_t *rx = dpi_instance();
    rx->cfg.fr_thresh = fr_thresh;
    rx->cfg.n_lock = n_lock;
    rx->cfg.n_loss = n_loss;
    rx->cfg.rel_thresh = rel_thresh;
    rx->cfg.n_burst = n_burst;
}

void bfec_rx_exact_window(int exact)
{
    bfec_rx_set_exact(dpi_instance(), exact);
}

void bfec_rx_push_word(const signed char *llr)
{
    bfec_rx_word(dpi_instance(), llr);
}

void bfec_rx_end_input(void)
{
    bfec_rx_flush(dpi_instance());
}

int bfec_rx_frames(void)
{
    return bfec_rx_frames_ready(dpi_instance());
}

int bfec_rx_pop_frame(unsigned char *payload, int *tuser, int *mfc)
{
    bfec_frame_result_t res;
    if (!bfec_rx_take(dpi_instance(), payload, &res))
        return 0;
    *tuser = res.tuser;
    *mfc = res.mfc;
    return 1;
}

int bfec_rx_pop_beat(unsigned int *data, int *last, int *tuser)
{
    return bfec_rx_take_beat(dpi_instance(), data, last, tuser);
}

long long bfec_rx_counter(int id)
{
    return bfec_rx_get_counter(dpi_instance(), id);
}

int bfec_rx_state(int *offset, int *polarity)
{
    return bfec_rx_framer_state(dpi_instance(), offset, polarity);
}
