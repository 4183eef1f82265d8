#include <stdlib.h>
#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

#define SLOT(i) ((int)((unsigned long)(i) % WIN_SLOTS))

void bfec_window_init(bfec_window_t *win, bfec_drain_fn drain, void *ctx)
{
    memset(win, 0, sizeof(*win));
    win->drain = drain;
    win->drain_ctx = ctx;
    win->newest = -1;
    for (int s = 0; s < WIN_SLOTS; s++) {
        win->index[s] = -100;
        win->syn_index[s] = -100;
    }
}

static int block_held(const bfec_window_t *win, long i)
{
    return i >= 0 && win->index[SLOT(i)] == i && win->present[SLOT(i)];
}

static int set_live(const bfec_window_t *win, long i)
{
    return i >= 0 && win->syn_index[SLOT(i)] == i;
}

int bfec_window_set_valid(const bfec_window_t *win, long i)
{
    return block_held(win, i) && win->set_ok[SLOT(i)];
}

static void syn_xor(bfec_window_t *win, long set, int code, uint64_t delta)
{
    if (set_live(win, set))
        win->syn[SLOT(set)][code] ^= delta;
}

/* One component decode with veto; commits immediately. */
static void decode_code(bfec_window_t *win, long i, int r)
{
    int pos[3];
    uint64_t syn = win->syn[SLOT(i)][r];
    unsigned char *prev_bits = win->bits[SLOT(i - 1)];
    unsigned char *prev_rel = win->rel[SLOT(i - 1)];
    unsigned char *cur_bits = win->bits[SLOT(i)];
    unsigned char *cur_rel = win->rel[SLOT(i)];

    win->count.decodes++;
    if (!syn)
        return;
    int count = bfec_sc_decode((long long)syn, pos);
    if (count < 0) {
        win->count.fails++;
        return;
    }
    for (int k = 0; k < count; k++) {
        int p = pos[k];
        int rel = p < 512 ? prev_rel[BFEC_COLS * p + r] : cur_rel[BFEC_COLS * r + p - 512];
        if (rel) {
            win->count.vetoes++;
            return;
        }
    }
    for (int k = 0; k < count; k++) {
        int p = pos[k];
        if (p < 512) {
            prev_bits[BFEC_COLS * p + r] ^= 1;
            syn_xor(win, i - 1, p, bfec_sc_h(512 + r));
        } else {
            cur_bits[BFEC_COLS * r + p - 512] ^= 1;
            syn_xor(win, i + 1, p - 512, bfec_sc_h(r));
        }
    }
    win->syn[SLOT(i)][r] = 0;
    win->count.flips += count;
}

/* Idealized pass: valid sets among j-3..j, even-numbered sets first, commit at once. */
static void pass_ideal(bfec_window_t *win, long j)
{
    for (int parity = 0; parity < 2; parity++)
        for (long i = j - 3; i <= j; i++) {
            if (i < 0 || (i & 1) != parity || !bfec_window_set_valid(win, i))
                continue;
            for (int r = 0; r < BFEC_ROWS; r++)
                decode_code(win, i, r);
        }
}

static void drain_block(bfec_window_t *win, long b)
{
    if (!block_held(win, b))
        return;
    int s = SLOT(b);
    int chk_skip = !bfec_window_set_valid(win, b);
    if (win->drain)
        win->drain(win->drain_ctx, win->bits[s], win->syn[s], chk_skip, &win->info[s]);
    win->present[s] = 0;
}

/* Slots for block j and for set j + 1, whose column part starts with B(j). */
static void open_block(bfec_window_t *win, long j)
{
    int s = SLOT(j);
    int next = SLOT(j + 1);

    /* the block leaving slot s was drained four passes ago */
    win->index[s] = j;
    win->present[s] = 0;
    win->pushed[s] = 0;
    win->starts[s] = 0;
    win->set_ok[s] = 0;
    memset(win->syn[next], 0, sizeof(win->syn[next]));
    win->syn_index[next] = j + 1;
    if (win->syn_index[s] != j) {
        memset(win->syn[s], 0, sizeof(win->syn[s]));
        win->syn_index[s] = j;
    }
}

static void run_pass(bfec_window_t *win, long j)
{
    win->count.passes++;
    if (win->exact)
        bfec_window_pass_exact(win, j);
    else
        pass_ideal(win, j);
    drain_block(win, j - 4);
}

void bfec_window_push(bfec_window_t *win, const unsigned char *bits, const unsigned char *rel,
                      int starts, const bfec_block_info_t *info)
{
    long j = ++win->newest;
    int s = SLOT(j);
    uint64_t *col = win->syn[SLOT(j + 1)];

    open_block(win, j);
    memcpy(win->bits[s], bits, BFEC_BLOCK_BITS);
    memcpy(win->rel[s], rel, BFEC_BLOCK_BITS);
    win->present[s] = 1;
    win->pushed[s] = 1;
    win->starts[s] = starts;
    win->set_ok[s] = !starts && block_held(win, j - 1);
    win->info[s] = *info;
    win->info[s].index = j;

    /* row syndromes into set j, column syndromes into set j + 1 */
    for (int r = 0; r < BFEC_ROWS; r++) {
        uint64_t row = 0;
        const unsigned char *line = bits + BFEC_COLS * r;
        for (int c = 0; c < BFEC_COLS; c++)
            if (line[c]) {
                row ^= bfec_sc_h(512 + c);
                col[c] ^= bfec_sc_h(r);
            }
        win->syn[s][r] ^= row;
    }
    win->count.blocks++;
    run_pass(win, j);
}

void bfec_window_absent(bfec_window_t *win)
{
    long j = ++win->newest;
    open_block(win, j);
    win->count.absent_passes++;
    run_pass(win, j);
}

int bfec_window_held(const bfec_window_t *win)
{
    int held = 0;
    for (long i = win->newest - 4; i <= win->newest; i++)
        held += block_held(win, i);
    return held;
}

void bfec_window_flush(bfec_window_t *win)
{
    while (bfec_window_held(win))
        bfec_window_absent(win);
}

/* Codes of sets newest-3 .. newest+1 whose stored syndrome differs from the stored bits. */
int bfec_window_check(const bfec_window_t *win)
{
    int bad = 0;
    long j = win->newest;

    for (long i = j - 3; i <= j + 1; i++) {
        int prev_ok = i >= 1 && win->index[SLOT(i - 1)] == i - 1 && win->pushed[SLOT(i - 1)];
        int cur_ok = i <= j && win->index[SLOT(i)] == i && win->pushed[SLOT(i)];
        if (!prev_ok || !set_live(win, i))
            continue;
        if (i <= j && !cur_ok)
            continue;
        const unsigned char *prev = win->bits[SLOT(i - 1)];
        const unsigned char *cur = win->bits[SLOT(i)];
        for (int r = 0; r < BFEC_ROWS; r++) {
            uint64_t syn = 0;
            for (int p = 0; p < 512; p++)
                if (prev[BFEC_COLS * p + r])
                    syn ^= bfec_sc_h(p);
            if (i <= j)
                for (int c = 0; c < BFEC_COLS; c++)
                    if (cur[BFEC_COLS * r + c])
                        syn ^= bfec_sc_h(512 + c);
            bad += syn != win->syn[SLOT(i)][r];
        }
    }
    return bad;
}

/* Flip one stored bit of block i and the syndromes of both codes that hold it. */
void bfec_window_inject(bfec_window_t *win, long i, int row, int col)
{
    if (win->index[SLOT(i)] != i)
        return;
    win->bits[SLOT(i)][BFEC_COLS * row + col] ^= 1;
    syn_xor(win, i, row, bfec_sc_h(512 + col));
    syn_xor(win, i + 1, col, bfec_sc_h(row));
}
