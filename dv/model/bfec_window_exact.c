#include <string.h>

#include "bfec_internal.h"
#include "bfec_model.h"

#define BANKS 32
#define QUEUE_DEPTH 4
#define MAX_CROSS_TARGETS 3     /* per bank and decision */
#define QUEUE_ROOM 16           /* room past the depth, so an overflow is seen, never hidden */
#define LATENCY 21              /* syndrome read to commit decision */
#define QUEUE_DELAY 2           /* decision to the end of the cycle that merges its deltas */
#define LIST_CYCLE 190          /* replay list taken */
#define REPLAY_FIRST_STRIPE 64
#define REPLAY_LAST_STRIPE 69
#define MAX_CYCLES 400
#define MAX_DECODES (2 * 1024 + 6 * 16)
#define TARGET_SETS 6           /* sets j-4 .. j+1 */

#define SLOT(i) ((int)((unsigned long)(i) % WIN_SLOTS))

typedef struct {
    long set;
    int code;
    int lane;
    int decoder;
    int half;     /* 0 first, 1 second, 2 replay */
    int read;     /* issue cycle */
    uint64_t syn;
    int count;    /* decoder result, -1 on failure */
    int pos[3];
    int veto;
} decode_t;

typedef struct {
    long set;
    int code;
    uint64_t value;
    int deltas;  /* deltas merged into the entry */
} entry_t;

typedef struct {
    entry_t entry[QUEUE_DEPTH + QUEUE_ROOM];
    int count;
} queue_t;

typedef struct {
    long set;
    int code;
    uint64_t value;
} delta_t;

typedef struct {
    bfec_window_t *win;
    long pass;
    queue_t queue[BANKS];
    delta_t decided[QUEUE_DELAY + 1][10 * 4];  /* deltas of the decisions not yet merged */
    int decided_count[QUEUE_DELAY + 1];
    int pending[TARGET_SETS][BFEC_ROWS];
    int last_write[TARGET_SETS][BFEC_ROWS];
    int inputs[QUEUE_DELAY + 1][BANKS];  /* queue inputs of the commits of each decision in flight */
    decode_t decodes[MAX_DECODES];
    int decode_count;
    int by_cycle[MAX_CYCLES][10];
    int by_cycle_count[MAX_CYCLES];
    unsigned char stale_code[BFEC_ROWS];  /* stale codes of the retiring set */
    int replay_stripe[6];
    int replay_stripes;
    unsigned char listed[BFEC_ROWS];
    unsigned char replayed[BFEC_ROWS];
} pass_state_t;

static _Thread_local pass_state_t ps;

static int target_index(long set)
{
    return (int)(set - (ps.pass - 4));
}

static int target_tracked(long set)
{
    int t = target_index(set);
    return t >= 0 && t < TARGET_SETS;
}

/* ISSUE */

/* Even-numbered sets in the first half, odd ones in the second, the lower index on lane 0. */
static void half_sets(long j, int half, long *lane_set)
{
    long low;
    if (half == 0)
        low = j & 1 ? j - 3 : j - 2;
    else
        low = j & 1 ? j - 2 : j - 3;
    lane_set[0] = low;
    lane_set[1] = low + 2;
}

static void issue(long j, int tau)
{
    bfec_window_t *win = ps.win;

    for (int lane = 0; lane < 2; lane++) {
        for (int k = 5 * tau; k < 5 * tau + 5; k++) {
            long set;
            int code;
            int half;

            if (k < 1024) {
                long lane_set[2];
                half = k < 512 ? 0 : 1;
                half_sets(j, half, lane_set);
                set = lane_set[lane];
                code = k % 512;
            } else {
                int q = k / 16;
                int u = q - REPLAY_FIRST_STRIPE;
                if (lane != 0 || (j & 1) || u >= ps.replay_stripes)
                    continue;
                half = 2;
                set = j - 3;
                code = 16 * ps.replay_stripe[u] + k % 16;
                if (!ps.listed[code])
                    continue;
                ps.replayed[code] = 1;
                win->count.replays++;
            }
            if (set < 0 || !bfec_window_set_valid(win, set))
                continue;

            decode_t *d = &ps.decodes[ps.decode_count++];
            d->set = set;
            d->code = code;
            d->lane = lane;
            d->decoder = 5 * lane + k % 5;
            d->half = half;
            d->read = tau;
            d->syn = win->syn[SLOT(set)][code];
            d->count = d->syn ? bfec_sc_decode((long long)d->syn, d->pos) : 0;
            d->veto = 0;
            for (int n = 0; n < d->count; n++) {
                int p = d->pos[n];
                const unsigned char *rel = p < 512 ? win->rel[SLOT(set - 1)] + BFEC_COLS * p + code
                                                   : win->rel[SLOT(set)] + BFEC_COLS * code + p - 512;
                d->veto |= *rel;
            }
            if (d->count < 0)
                win->count.fails++;
            win->count.decodes++;

            int c = tau + LATENCY;
            ps.by_cycle[c][ps.by_cycle_count[c]++] = ps.decode_count - 1;
        }
    }
}

/* COMMIT DECISION */

static void crossing(const decode_t *d, int n, long *set, int *code, uint64_t *value)
{
    int p = d->pos[n];
    if (p < 512) {
        *set = d->set - 1;
        *code = p;
        *value = bfec_sc_h(512 + d->code);
    } else {
        *set = d->set + 1;
        *code = p - 512;
        *value = bfec_sc_h(d->code);
    }
}

static int is_candidate(const decode_t *d)
{
    return d->count > 0 && !d->veto;
}

static int commit_before(const decode_t *a, const decode_t *b)
{
    int ha = a->half == 0 ? 0 : 1;
    int hb = b->half == 0 ? 0 : 1;
    if (ha != hb)
        return ha < hb;
    return a->decoder < b->decoder;
}

typedef struct {
    long set;
    int code;
} target_t;

/* Adds a crossing target to the distinct targets of a decision, kept in the order of their first
 * delta. Returns 1 when the target is new. */
static int add_target(target_t *list, int *count, long set, int code)
{
    for (int e = 0; e < *count; e++)
        if (list[e].set == set && list[e].code == code)
            return 0;
    list[*count].set = set;
    list[*count].code = code;
    (*count)++;
    return 1;
}

static void decide(int tau)
{
    bfec_window_t *win = ps.win;
    int count = ps.by_cycle_count[tau];
    const int *cycle = ps.by_cycle[tau];  /* filled by issue() in decoder order */
    int order[10];
    int refused[10];
    int idle[10];
    int room[BANKS];
    int own[BANKS];
    int cross[BANKS];
    target_t targets[10 * 3];
    int target_count = 0;

    /* refusal: candidates in decoder order, running counts per bank */
    /* Room when this decision's inputs merge: a head leaves at the end of each cycle until then,
     * and the inputs of the decisions in flight merge first as new entries. */
    for (int b = 0; b < BANKS; b++) {
        int held = ps.queue[b].count;
        for (int k = QUEUE_DELAY; k >= 1; k--) {
            held = held > 0 ? held - 1 : 0;
            held += tau >= k ? ps.inputs[(tau - k) % (QUEUE_DELAY + 1)][b] : 0;
        }
        held = held > 0 ? held - 1 : 0;
        room[b] = QUEUE_DEPTH - held;
    }
    memset(own, 0, sizeof(own));
    memset(cross, 0, sizeof(cross));
    for (int i = 0; i < count; i++) {
        const decode_t *d = &ps.decodes[cycle[i]];
        refused[i] = 0;
        idle[i] = 1;
        if (!is_candidate(d))
            continue;
        int banks[4];
        banks[0] = d->code % BANKS;
        own[banks[0]]++;
        for (int n = 0; n < d->count; n++) {
            long set;
            int code;
            uint64_t value;
            crossing(d, n, &set, &code, &value);
            banks[n + 1] = code % BANKS;
            cross[banks[n + 1]] += add_target(targets, &target_count, set, code);
        }
        for (int n = 0; n <= d->count; n++) {
            int b = banks[n];
            refused[i] |= own[b] + cross[b] > room[b] || cross[b] > MAX_CROSS_TARGETS;
            idle[i] &= room[b] == QUEUE_DEPTH;
        }
    }

    /* commit order: first half before the rest, then decoder index */
    for (int i = 0; i < count; i++)
        order[i] = i;
    for (int i = 1; i < count; i++)
        for (int k = i; k > 0 && commit_before(&ps.decodes[cycle[order[k]]],
                                               &ps.decodes[cycle[order[k - 1]]]); k--) {
            int t = order[k];
            order[k] = order[k - 1];
            order[k - 1] = t;
        }

    int commits[10];
    int commit_count = 0;
    for (int i = 0; i < count; i++) {
        decode_t *d = &ps.decodes[cycle[order[i]]];
        int t = target_index(d->set);
        int stale = ps.pending[t][d->code] > 0 || ps.last_write[t][d->code] >= d->read;

        if (stale) {
            win->count.stale++;
            win->count.stale_unexpected += d->half != 1;
            if (d->half == 1 && d->set == ps.pass - 3 && !(ps.pass & 1))
                ps.stale_code[d->code] = 1;
            continue;
        }
        if (d->count > 0 && d->veto) {
            win->count.vetoes++;
            continue;
        }
        if (!is_candidate(d))
            continue;
        if (refused[order[i]] && win->refusal_off) {
            win->count.unrefused++;
        } else if (refused[order[i]]) {
            win->count.refused++;
            win->count.refused_oldest += d->set == ps.pass - 3;
            win->count.refused_idle += idle[order[i]];
            continue;
        }

        /* commit: flips now, deltas pending until written */
        for (int n = 0; n < d->count; n++) {
            int p = d->pos[n];
            if (p < 512)
                win->bits[SLOT(d->set - 1)][BFEC_COLS * p + d->code] ^= 1;
            else
                win->bits[SLOT(d->set)][BFEC_COLS * d->code + p - 512] ^= 1;
        }
        win->count.flips += d->count;
        ps.pending[t][d->code]++;
        for (int n = 0; n < d->count; n++) {
            long set;
            int code;
            uint64_t value;
            crossing(d, n, &set, &code, &value);
            if (target_tracked(set))
                ps.pending[target_index(set)][code]++;
        }
        commits[commit_count++] = cycle[order[i]];
    }

    /* queue order: own deltas by decoder, then crossing targets by first delta among all candidates */
    for (int i = 1; i < commit_count; i++)
        for (int k = i; k > 0 && ps.decodes[commits[k]].decoder < ps.decodes[commits[k - 1]].decoder; k--) {
            int t = commits[k];
            commits[k] = commits[k - 1];
            commits[k - 1] = t;
        }
    int slot = tau % (QUEUE_DELAY + 1);
    int *inputs = ps.inputs[slot];
    ps.decided_count[slot] = 0;
    memset(inputs, 0, sizeof(ps.inputs[slot]));
    for (int i = 0; i < commit_count; i++) {
        const decode_t *d = &ps.decodes[commits[i]];
        delta_t *x = &ps.decided[slot][ps.decided_count[slot]++];
        x->set = d->set;
        x->code = d->code;
        x->value = d->syn;
        inputs[d->code % BANKS]++;
    }
    for (int e = 0; e < target_count; e++) {
        int hit = 0;
        for (int i = 0; i < commit_count; i++) {
            const decode_t *d = &ps.decodes[commits[i]];
            for (int n = 0; n < d->count; n++) {
                delta_t x;
                crossing(d, n, &x.set, &x.code, &x.value);
                if (x.set != targets[e].set || x.code != targets[e].code)
                    continue;
                ps.decided[slot][ps.decided_count[slot]++] = x;
                hit = 1;
            }
        }
        inputs[targets[e].code % BANKS] += hit;
    }
}

/* END OF CYCLE: queue heads to the store, then the deltas decided QUEUE_DELAY cycles earlier */

static void end_of_cycle(int tau)
{
    bfec_window_t *win = ps.win;

    for (int b = 0; b < BANKS; b++) {
        queue_t *q = &ps.queue[b];
        if (!q->count)
            continue;
        entry_t *e = &q->entry[0];
        if (win->syn_index[SLOT(e->set)] == e->set)
            win->syn[SLOT(e->set)][e->code] ^= e->value;
        if (target_tracked(e->set)) {
            ps.pending[target_index(e->set)][e->code] -= e->deltas;
            ps.last_write[target_index(e->set)][e->code] = tau;
        }
        memmove(q->entry, q->entry + 1, (q->count - 1) * sizeof(entry_t));
        q->count--;
    }

    if (tau < QUEUE_DELAY)
        return;
    int slot = (tau - QUEUE_DELAY) % (QUEUE_DELAY + 1);
    for (int i = 0; i < ps.decided_count[slot]; i++) {
        const delta_t *x = &ps.decided[slot][i];
        queue_t *q = &ps.queue[x->code % BANKS];
        int merged = 0;
        for (int e = 0; e < q->count && !merged; e++)
            if (q->entry[e].set == x->set && q->entry[e].code == x->code) {
                q->entry[e].value ^= x->value;
                q->entry[e].deltas++;
                merged = 1;
            }
        if (merged)
            continue;
        if (q->count == QUEUE_DEPTH + QUEUE_ROOM) {
            win->count.dropped++;
            continue;
        }
        if (q->count == QUEUE_DEPTH)
            win->count.overflow++;
        entry_t *e = &q->entry[q->count++];
        if (q->count > win->count.queue_peak)
            win->count.queue_peak = q->count;
        e->set = x->set;
        e->code = x->code;
        e->value = x->value;
        e->deltas = 1;
    }
    ps.decided_count[slot] = 0;
}

/* Replay list: stripes of the retiring set holding a stale code, ascending. */
static void take_replay_list(void)
{
    ps.replay_stripes = 0;
    for (int s = 0; s < BFEC_ROWS / 16; s++) {
        int any = 0;
        for (int k = 0; k < 16; k++)
            any |= ps.stale_code[16 * s + k];
        if (!any || ps.replay_stripes == REPLAY_LAST_STRIPE - REPLAY_FIRST_STRIPE + 1)
            continue;
        ps.replay_stripe[ps.replay_stripes++] = s;
        for (int k = 0; k < 16; k++)
            ps.listed[16 * s + k] = ps.stale_code[16 * s + k];
    }
}

void bfec_window_pass_exact(bfec_window_t *win, long j)
{
    memset(&ps, 0, sizeof(ps));
    ps.win = win;
    ps.pass = j;
    for (int t = 0; t < TARGET_SETS; t++)
        for (int r = 0; r < BFEC_ROWS; r++)
            ps.last_write[t][r] = -1000;

    int last_issue = (1024 + 16 * (REPLAY_LAST_STRIPE - REPLAY_FIRST_STRIPE + 1)) / 5;
    for (int tau = 0; tau < MAX_CYCLES; tau++) {
        if (tau == LIST_CYCLE && !(j & 1))
            take_replay_list();
        if (tau <= last_issue)
            issue(j, tau);
        decide(tau);
        end_of_cycle(tau);

        int busy = tau <= last_issue + LATENCY + QUEUE_DELAY;
        for (int k = 0; k <= QUEUE_DELAY; k++)
            busy |= ps.decided_count[k] != 0;
        for (int b = 0; b < BANKS && !busy; b++)
            busy = ps.queue[b].count > 0;
        if (!busy)
            break;
    }

    /* stale codes of the retiring set that no replay covered */
    for (int r = 0; r < BFEC_ROWS; r++)
        if (ps.stale_code[r] && !ps.replayed[r])
            win->count.unreplayed++;
}
