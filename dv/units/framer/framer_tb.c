#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef uint32_t svBitVecVal;  // as fixed by the DPI standard

// FRAME
#define LANES 1152
#define LLR_W 5
#define FRAME_WORDS 256
#define FRAME_LEN (LANES * FRAME_WORDS)
#define CW_LEN 288
#define CW_INFO 256
#define CW_PAR 32
#define CWS (FRAME_LEN / CW_LEN)
#define AW_LEN 128
#define VEC_WORDS (LANES * LLR_W / 32)
#define HARD_WORDS ((2 * LANES + 63) / 64)
#define SLIP_CHECKS 96
#define ZERO_LINE 200  // zero bits of the header, row 0 columns 168..255
#define ZERO_BITS 88
#define ZERO_LIMIT 22

static const uint64_t AW_LO = 0x1f0c8c438c296d52ULL;
static const uint64_t AW_HI = 0x37bf42e81b776557ULL;

static int aw_bit(int i) { return (int)(((i < 64) ? AW_LO >> i : AW_HI >> (i - 64)) & 1); }

// RANDOM NUMBERS
static uint64_t splitmix(uint64_t *s) {
  uint64_t z = (*s += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static double unit_rand(uint64_t *s) { return (double)(splitmix(s) >> 11) / 9007199254740992.0; }

static int range_rand(uint64_t *s, int lo, int hi) {
  return lo + (int)(splitmix(s) % (uint64_t)(hi - lo + 1));
}

// INNER CODE
// Line positions of the 17 bits of each check, built from the shifts.
static const int SHIFT_A[8] = {12, 31, 6, 24, 18, 31, 1, 20};
static const int SHIFT_D[8] = {9, 11, 13, 15, 5, 3, 7, 1};
static int check_line[CW_PAR][17];

static int info_line(int k) { return k < 128 ? k : k + 32; }

static void code_init(void) {
  for (int i = 0; i < CW_PAR; i++) {
    int n = 0;
    for (int q = 0; q < 8; q++) {
      for (int second = 0; second < 2; second++) {
        int offset = (i + SHIFT_A[q] + second * SHIFT_D[q]) % 32;
        int k = (offset / 16) * 128 + (offset % 16) * 8 + q;
        check_line[i][n++] = info_line(k);
      }
    }
    check_line[i][n] = 128 + i;
  }
}

// Fill the parity positions of one codeword whose information positions are set.
static void encode_cw(uint8_t *line) {
  for (int i = 0; i < CW_PAR; i++) {
    int p = 0;
    for (int s = 0; s < 16; s++) p ^= line[check_line[i][s]];
    line[128 + i] = (uint8_t)p;
  }
}

static int unsat_checks(const uint8_t *line) {
  int unsat = 0;
  for (int i = 0; i < CW_PAR; i++) {
    int p = 0;
    for (int s = 0; s < 17; s++) p ^= line[check_line[i][s]];
    unsat += p;
  }
  return unsat;
}

// SCENARIO
// IMP_INVERT is a polarity slip of the channel, IMP_FLIP a burst of negated LLRs that
// leaves the channel polarity alone. IMP_CHECKS negates the parity LLRs of the first
// `param` checks of codewords 1 to 3 of a frame, so exactly that many checks fail.
// IMP_ZERO_ONES sends exactly `param` of the zero bits of a frame's header as ones.
enum { IMP_INVERT, IMP_ZERO, IMP_WRONG, IMP_AW_ERRORS, IMP_FLIP, IMP_CHECKS, IMP_ZERO_ONES };

typedef struct {
  int kind;
  long long start;  // line position from the start of frame 0
  long long len;
  int param;  // IMP_AW_ERRORS: hard-decision errors in the alignment word; IMP_CHECKS: checks
} imp_t;

#define MAX_IMP 48

typedef struct {
  char label[96];
  uint64_t seed;
  long long phase;  // line position of the first LLR delivered
  long long words;  // valid words delivered
  double ber;
  int thresh;
  int n_lock;
  int n_loss;
  double gap_prob;  // chance of a gap after a valid word
  int gap_max;
  int fakes;  // alignment words or their inverse placed in the payload of every frame
  int fake_cw_start;  // the patterns start a codeword
  long long fake_tail_frame;  // frame whose last codeword starts with the alignment word
  int fake_tail_every;  // every frame's last codeword does
  int invert_all;
  int nimp;
  imp_t imp[MAX_IMP];
  // expectations from the rules; -1 or 0 leaves one out
  int exp_slips;
  int exp_losses;
  int exp_misses;
  int exp_locks;
  double max_lock_frames;
  long long relock_from;  // line position after which a relock is timed
  double max_relock_frames;
  long long exp_lock_pair;
  long long exp_loss_pair;
  int truth;  // released frames checked against the channel: 2 grid and polarity, 1 grid, 0 none
  int hold_report;
} run_t;

#define MAX_RUNS 64
static run_t runs[MAX_RUNS];
static int nruns;
static char test_name[64];
static int errors;
static int checks;

#define FAIL(...)                  \
  do {                             \
    printf("ERROR: ");             \
    printf(__VA_ARGS__);           \
    printf("\n");                  \
    errors++;                      \
  } while (0)

static run_t *add_run(const char *label, uint64_t seed) {
  if (nruns >= MAX_RUNS) {
    FAIL("too many runs");
    exit(1);
  }
  run_t *r = &runs[nruns++];
  memset(r, 0, sizeof(*r));
  snprintf(r->label, sizeof(r->label), "%s", label);
  r->seed = seed;
  r->thresh = 24;
  r->n_lock = 2;
  r->n_loss = 4;
  r->words = 6 * FRAME_WORDS;
  r->exp_slips = 0;
  r->exp_losses = 0;
  r->exp_misses = -1;
  r->exp_locks = 1;
  r->max_lock_frames = 3.0;
  r->relock_from = -1;
  r->exp_lock_pair = -1;
  r->truth = 2;
  r->exp_loss_pair = -1;
  r->fake_tail_frame = -1;
  return r;
}

static void add_imp(run_t *r, int kind, long long start, long long len, int param) {
  if (r->nimp >= MAX_IMP) {
    FAIL("too many impairments");
    exit(1);
  }
  imp_t *m = &r->imp[r->nimp++];
  m->kind = kind;
  m->start = start;
  m->len = len;
  m->param = param;
}

// Phase that puts the alignment word at lane offset o, the stream starting `word` words
// before the first frame boundary that it sees whole.
static long long phase_for(int offset, int word) {
  long long first = 2LL * FRAME_LEN;
  return first - (long long)word * LANES - offset;
}

// FRAME GENERATOR AND CHANNEL
static run_t *run;
static long long cache_frame[2];
static int8_t *cache_llr[2];
static uint8_t *frame_bits;
static long long gen_bits;
static long long gen_errors;

static int8_t negate_llr(int8_t v) { return v == -16 ? 15 : (int8_t)-v; }

static int true_inverted(long long pos) {
  int inv = run->invert_all;
  for (int i = 0; i < run->nimp; i++) {
    const imp_t *m = &run->imp[i];
    if (m->kind == IMP_INVERT && pos >= m->start && pos < m->start + m->len) inv ^= 1;
  }
  return inv;
}

static void make_frame(long long f, int8_t *llr) {
  uint64_t s = run->seed * 0x100000001b3ULL + (uint64_t)f * 0x9e3779b97f4a7c15ULL + 7;
  uint8_t *b = frame_bits;

  // information bits, header in codeword 0
  for (int c = 0; c < CWS; c++) {
    uint8_t *cw = b + c * CW_LEN;
    for (int k = 0; k < CW_INFO; k += 64) {
      uint64_t r = splitmix(&s);
      for (int j = 0; j < 64; j++) cw[info_line(k + j)] = (uint8_t)((r >> j) & 1);
    }
  }
  for (int k = 0; k < CW_INFO; k++) {
    int v = 0;
    if (k < AW_LEN) v = aw_bit(k);
    else if (k < 144) v = (int)((f >> (k - 128)) & 1);
    else if (k < 152) v = (0x5a >> (k - 144)) & 1;
    else if (k < 168) v = (f == 0) ? (k - 152) & 1 : 0;
    b[info_line(k)] = (uint8_t)v;
  }

  // alignment-like patterns in the payload, each over 128 information positions in a row
  for (int n = 0; n < run->fakes; n++) {
    int c = range_rand(&s, 1, CWS - 2);
    int x = range_rand(&s, 0, 128);
    int inv = (int)(splitmix(&s) & 1);
    for (int i = 0; i < AW_LEN; i++) {
      int k = run->fake_cw_start ? i : 128 + x + i;
      int pos = (k < CW_INFO) ? c * CW_LEN + info_line(k) : (c + 1) * CW_LEN + info_line(k - CW_INFO);
      b[pos] = (uint8_t)(aw_bit(i) ^ inv);
    }
  }
  if (f == run->fake_tail_frame || run->fake_tail_every) {
    for (int i = 0; i < AW_LEN; i++) b[(CWS - 1) * CW_LEN + i] = (uint8_t)aw_bit(i);
  }

  for (int c = 0; c < CWS; c++) encode_cw(b + c * CW_LEN);

  // noisy LLRs: magnitude 1..16 for a 1, 1..15 for a 0
  // Each 64-bit draw serves three positions: 16 bits against the error rate, 4 for the
  // magnitude.
  uint32_t ber_limit = (uint32_t)(run->ber * 65536.0 + 0.5);
  for (int i = 0; i < FRAME_LEN; i += 3) {
    uint64_t r = splitmix(&s);
    for (int j = 0; j < 3 && i + j < FRAME_LEN; j++, r >>= 21) {
      int bit = b[i + j];
      int hard = bit ^ ((uint32_t)(r & 0xffff) < ber_limit);
      int mag = (int)((r >> 16) & 15);
      if (mag == 0) mag = hard ? 16 : 15;
      llr[i + j] = (int8_t)(hard ? -mag : mag);
    }
  }

  // impairments that replace LLRs
  long long base = f * FRAME_LEN;
  for (int m = 0; m < run->nimp; m++) {
    const imp_t *im = &run->imp[m];
    long long a = im->start > base ? im->start : base;
    long long e = im->start + im->len < base + FRAME_LEN ? im->start + im->len : base + FRAME_LEN;
    if (a >= e || im->kind == IMP_INVERT || im->kind == IMP_FLIP) continue;
    if (im->kind == IMP_ZERO) {
      for (long long p = a; p < e; p++) llr[p - base] = 0;
    } else if (im->kind == IMP_WRONG) {
      for (long long p = a; p < e; p++) llr[p - base] = b[p - base] ? 15 : -16;
    } else if (im->kind == IMP_CHECKS) {
      for (int n = 0; n < im->param; n++) {
        long long p = a + (1 + n / CW_PAR) * CW_LEN + 128 + n % CW_PAR;
        if (p < base + FRAME_LEN) llr[p - base] = negate_llr(llr[p - base]);
      }
    } else if (im->kind == IMP_ZERO_ONES) {
      for (int i = 0; i < ZERO_BITS; i++) {
        int mag = range_rand(&s, 1, 15);
        llr[ZERO_LINE + i] = (int8_t)((i < im->param) ? -mag : mag);
      }
    } else if (im->kind == IMP_AW_ERRORS) {
      int pick[AW_LEN];
      for (int i = 0; i < AW_LEN; i++) pick[i] = i;
      for (int i = AW_LEN - 1; i > 0; i--) {
        int j = range_rand(&s, 0, i);
        int t = pick[i];
        pick[i] = pick[j];
        pick[j] = t;
      }
      for (int i = 0; i < AW_LEN; i++) {
        int pos = pick[i];
        int mag = range_rand(&s, 1, 15);
        int wrong = i < im->param;
        llr[pos] = (int8_t)((b[pos] ^ wrong) ? -mag : mag);
      }
    }
  }

  // measured hard-decision error rate before polarity slips
  for (int i = 0; i < FRAME_LEN; i++) {
    gen_errors += (llr[i] < 0) != b[i];
  }
  gen_bits += FRAME_LEN;

  // polarity slips
  for (int m = 0; m < run->nimp; m++) {
    const imp_t *im = &run->imp[m];
    if (im->kind != IMP_INVERT && im->kind != IMP_FLIP) continue;
    long long a = im->start > base ? im->start : base;
    long long e = im->start + im->len < base + FRAME_LEN ? im->start + im->len : base + FRAME_LEN;
    for (long long p = a; p < e; p++) llr[p - base] = negate_llr(llr[p - base]);
  }
  if (run->invert_all) {
    for (int i = 0; i < FRAME_LEN; i++) llr[i] = negate_llr(llr[i]);
  }
}

static const int8_t *frame_llr(long long f) {
  for (int i = 0; i < 2; i++) {
    if (cache_frame[i] == f) return cache_llr[i];
  }
  int slot = (cache_frame[0] < cache_frame[1]) ? 0 : 1;
  make_frame(f, cache_llr[slot]);
  cache_frame[slot] = f;
  return cache_llr[slot];
}

static void read_line(long long pos, int8_t *out, int len) {
  while (len > 0) {
    long long f = pos / FRAME_LEN;
    int at = (int)(pos - f * FRAME_LEN);
    int n = FRAME_LEN - at < len ? FRAME_LEN - at : len;
    memcpy(out, frame_llr(f) + at, (size_t)n);
    out += n;
    pos += n;
    len -= n;
  }
}

// REFERENCE FRAMER
enum { HUNT, PRESYNC, LOCK };

typedef struct {
  int rel, sof, sos, word, locked, inverted, ev_lock, ev_loss, ev_slip;
  int8_t llr[LANES];
} expect_t;

typedef struct {
  int state, offset, inverted, word, count, sos;
} framer_t;

static framer_t fm;

#define QUEUE 64
static expect_t queue[QUEUE];
static int q_head, q_count;

// run statistics
static long long pairs;
static long long first_lock_pair, last_loss_pair, relock_pair;
static int n_locks, n_losses, n_slips, n_misses, max_mismatch, lock_checks;
static long long frames_released;
static int truth_errors;

static int max_int(int a, int b) { return a > b ? a : b; }

static void hard_bits(const int8_t *prev, const int8_t *cur, uint64_t *hard) {
  for (int w = 0; w < HARD_WORDS; w++) {
    uint64_t bits = 0;
    for (int j = 0; j < 64; j++) {
      int i = w * 64 + j;
      int8_t v = (i < LANES) ? prev[i] : cur[i - LANES];
      bits |= (uint64_t)(v < 0) << j;
    }
    hard[w] = bits;
  }
}

static uint64_t bits64(const uint64_t *hard, int pos) {
  int w = pos >> 6;
  int s = pos & 63;
  if (s == 0) return hard[w];
  return (hard[w] >> s) | (hard[w + 1] << (64 - s));
}

static int mismatches(const uint64_t *hard, int offset) {
  return __builtin_popcountll(bits64(hard, offset) ^ AW_LO) +
         __builtin_popcountll(bits64(hard, offset + 64) ^ AW_HI);
}

// Checks of codewords 1 to 3 of the aligned word that fail in the given polarity, on the
// hard decisions of the LLRs as they would leave (a zero LLR is a 0 either way).
static int slip_unsat(const int8_t *prev, const int8_t *cur, int offset, int inverted) {
  uint8_t line[CW_LEN];
  int unsat = 0;
  for (int c = 1; c < 4; c++) {
    for (int j = 0; j < CW_LEN; j++) {
      int lane = offset + c * CW_LEN + j;
      int8_t v = (lane < LANES) ? prev[lane] : cur[lane - LANES];
      if (inverted) v = negate_llr(v);
      line[j] = (uint8_t)(v < 0);
    }
    unsat += unsat_checks(line);
  }
  return unsat;
}

// Zero bits of the header that read as 1 at a hunt candidate, in its polarity.
static int zero_ones(const int8_t *prev, const int8_t *cur, int offset, int inverted) {
  int ones = 0;
  for (int i = 0; i < ZERO_BITS; i++) {
    int lane = offset + ZERO_LINE + i;
    int8_t v = (lane < LANES) ? prev[lane] : cur[lane - LANES];
    ones += inverted ? v > 0 : v < 0;
  }
  return ones;
}

static void truth_check_frame(long long pair, int offset, int inverted) {
  long long pos = run->phase + pair * LANES + offset;
  if (run->truth == 0) return;
  if (pos % FRAME_LEN != 0) {
    FAIL("%s: frame released at pair %lld, line position %lld, off the frame grid", run->label,
         pair, pos);
    truth_errors++;
  } else if (run->truth == 2 && inverted != true_inverted(pos)) {
    FAIL("%s: frame at pair %lld released with polarity %d, channel has %d", run->label, pair,
         inverted, true_inverted(pos));
    truth_errors++;
  }
}

static void framer_pair(const int8_t *prev, const int8_t *cur, expect_t *e) {
  uint64_t hard[HARD_WORDS];
  int checked = fm.state == HUNT || (fm.word + 1) % FRAME_WORDS == 0;
  if (checked) hard_bits(prev, cur, hard);
  int thresh = run->thresh;
  int n_lock = max_int(run->n_lock, 1);
  int n_loss = max_int(run->n_loss, 1);
  e->ev_lock = e->ev_loss = e->ev_slip = 0;

  if (fm.state == HUNT) {
    for (int o = 0; o < LANES; o++) {
      int mm = mismatches(hard, o);
      int norm = mm <= thresh;
      int inv = mm >= AW_LEN - thresh;
      if (norm || inv) {
        // Only the lowest hit of each group of 32 offsets is a candidate.
        if (zero_ones(prev, cur, o, !norm) > ZERO_LIMIT) {
          o |= 31;
          continue;
        }
        fm.offset = o;
        fm.inverted = !norm;
        fm.word = 0;
        if (n_lock <= 1) {
          fm.state = LOCK;
          fm.count = 0;
          fm.sos = 1;
          e->ev_lock = 1;
        } else {
          fm.state = PRESYNC;
          fm.count = 1;
        }
        break;
      }
    }
  } else {
    fm.word = (fm.word + 1) % FRAME_WORDS;
    if (fm.word == 0) {
      int mm = mismatches(hard, fm.offset);
      int mm_same = fm.inverted ? AW_LEN - mm : mm;
      int hit_same = mm_same <= thresh;
      int hit_other = mm_same >= AW_LEN - thresh;
      if (fm.state == PRESYNC) {
        if (!hit_same) {
          fm.state = HUNT;
          fm.count = 0;
        } else if (fm.count + 1 >= n_lock) {
          fm.state = LOCK;
          fm.count = 0;
          fm.sos = 1;
          e->ev_lock = 1;
        } else {
          fm.count++;
        }
      } else {
        fm.sos = 0;
        lock_checks++;
        if (hit_same) {
          fm.count = 0;
          if (mm_same > max_mismatch) max_mismatch = mm_same;
        } else if (hit_other &&
                   slip_unsat(prev, cur, fm.offset, fm.inverted) > SLIP_CHECKS / 2) {
          fm.inverted ^= 1;
          fm.count = 0;
          e->ev_slip = 1;
        } else {
          n_misses++;
          if (fm.count + 1 >= n_loss) {
            fm.state = HUNT;
            fm.count = 0;
            e->ev_loss = 1;
          } else {
            fm.count++;
          }
        }
      }
    }
  }

  e->locked = fm.state == LOCK;
  e->inverted = fm.inverted;
  e->rel = e->locked;
  e->word = fm.word;
  e->sof = fm.word == 0;
  e->sos = fm.sos;
  if (e->rel) {
    memcpy(e->llr, prev + fm.offset, (size_t)(LANES - fm.offset));
    memcpy(e->llr + LANES - fm.offset, cur, (size_t)fm.offset);
    if (fm.inverted) {
      for (int j = 0; j < LANES; j++) e->llr[j] = negate_llr(e->llr[j]);
    }
    if (e->sof) {
      frames_released++;
      truth_check_frame(pairs, fm.offset, fm.inverted);
    }
  }

  if (e->ev_lock) {
    n_locks++;
    if (first_lock_pair < 0) first_lock_pair = pairs;
    if (run->relock_from >= 0 && relock_pair < 0 &&
        run->phase + pairs * LANES >= run->relock_from)
      relock_pair = pairs;
  }
  if (e->ev_loss) {
    n_losses++;
    last_loss_pair = pairs;
  }
  if (e->ev_slip) n_slips++;
}

// STREAM AND GAPS
static int8_t prev_word[LANES];
static int8_t cur_word[LANES];
static long long words_out;
static int have_prev;
static int gap_left;
static uint64_t gap_rng;

static void pack_word(const int8_t *w, svBitVecVal *v) {
  uint64_t acc = 0;
  int fill = 0;
  int out = 0;
  for (int l = 0; l < LANES; l++) {
    acc |= (uint64_t)((uint32_t)w[l] & 31u) << fill;
    fill += LLR_W;
    if (fill >= 32) {
      v[out++] = (svBitVecVal)acc;
      acc >>= 32;
      fill -= 32;
    }
  }
}

// TEST PLANS
static uint64_t plan_rng;

static void add_slip_rule_run(int inverted);

static void plan_lock(void) {
  static const int offsets[] = {0, 1, 1151, 1024, 1025, 1100, 127, 600, -1, -1, -1, -1};
  int n = (int)(sizeof(offsets) / sizeof(offsets[0]));
  for (int i = 0; i < n; i++) {
    char label[96];
    int offset = offsets[i] >= 0 ? offsets[i] : range_rand(&plan_rng, 0, LANES - 1);
    int word = (i == 0) ? 0 : range_rand(&plan_rng, 0, FRAME_WORDS - 1);
    snprintf(label, sizeof(label), "lock offset %d, %d words ahead of a frame", offset, word);
    run_t *r = add_run(label, splitmix(&plan_rng));
    r->phase = phase_for(offset, word);
    r->words = 5 * FRAME_WORDS;
    r->ber = (i % 3 == 0) ? 0.0 : 1e-2;
    r->gap_prob = (i % 4 == 0) ? 0.0 : 0.02 * (i % 4);
    r->gap_max = (i % 2) ? 3 : 40;
  }
}

static void plan_hold(void) {
  run_t *r = add_run("hold 1000 frames at pre-FEC BER 5e-2", splitmix(&plan_rng));
  r->phase = phase_for(range_rand(&plan_rng, 0, LANES - 1), range_rand(&plan_rng, 0, 255));
  r->words = 1004LL * FRAME_WORDS;
  r->ber = 5e-2;
  r->gap_prob = 0.01;
  r->gap_max = 4;
  r->exp_misses = 0;
  r->hold_report = 1;
}

static void plan_inverted(void) {
  static const int offsets[] = {0, 1151, 1030, -1};
  for (int i = 0; i < 4; i++) {
    char label[96];
    int offset = offsets[i] >= 0 ? offsets[i] : range_rand(&plan_rng, 0, LANES - 1);
    snprintf(label, sizeof(label), "inverted stream, offset %d", offset);
    run_t *r = add_run(label, splitmix(&plan_rng));
    r->phase = phase_for(offset, range_rand(&plan_rng, 0, 255));
    r->invert_all = 1;
    r->ber = 1e-2;
    r->gap_prob = 0.05;
    r->gap_max = 5;
  }
}

// Frame k counted from the first frame boundary that the stream sees whole.
static long long frame_pos(const run_t *r, int k) {
  return ((r->phase + FRAME_LEN - 1) / FRAME_LEN + k) * (long long)FRAME_LEN;
}

static void plan_slip(void) {
  run_t *r;

  r = add_run("slip in mid frame, held to the end", splitmix(&plan_rng));
  r->phase = phase_for(700, 30);
  r->words = 7 * FRAME_WORDS;
  r->ber = 1e-2;
  add_imp(r, IMP_INVERT, frame_pos(r, 2) + 123457, 1LL << 40, 0);
  r->exp_slips = 1;

  r = add_run("slip in frame 2, slip back in frame 5", splitmix(&plan_rng));
  r->phase = phase_for(1120, 200);
  r->words = 8 * FRAME_WORDS;
  r->ber = 1e-2;
  r->gap_prob = 0.05;
  r->gap_max = 6;
  add_imp(r, IMP_INVERT, frame_pos(r, 2) + 5000, 3LL * FRAME_LEN, 0);
  r->exp_slips = 2;

  r = add_run("slip and slip back inside one frame", splitmix(&plan_rng));
  r->phase = phase_for(64, 10);
  r->words = 7 * FRAME_WORDS;
  r->ber = 1e-2;
  add_imp(r, IMP_INVERT, frame_pos(r, 2) + 70000, 150000, 0);
  r->exp_slips = 0;
  r->exp_misses = 0;

  r = add_run("slip and slip back at multiples of 32 lanes", splitmix(&plan_rng));
  r->phase = phase_for(1151, 100);
  r->words = 6 * FRAME_WORDS;
  add_imp(r, IMP_INVERT, frame_pos(r, 2) + 288 * 77 + 32, 288 * 100, 0);
  r->exp_slips = 0;
  r->exp_misses = 0;

  r = add_run("slip on a frame boundary", splitmix(&plan_rng));
  r->phase = phase_for(333, 77);
  r->words = 6 * FRAME_WORDS;
  r->ber = 2e-2;
  add_imp(r, IMP_INVERT, frame_pos(r, 3), 1LL << 40, 0);
  r->exp_slips = 1;

  r = add_run("slip back to normal from an inverted lock", splitmix(&plan_rng));
  r->phase = phase_for(1025, 3);
  r->words = 6 * FRAME_WORDS;
  r->invert_all = 1;
  r->gap_prob = 0.1;
  r->gap_max = 2;
  add_imp(r, IMP_INVERT, frame_pos(r, 2) + 200000, 1LL << 40, 0);
  r->exp_slips = 1;

  add_slip_rule_run(0);
  add_slip_rule_run(1);

  // Erased codewords give no evidence of a slip in either polarity.
  for (int inverted = 0; inverted < 2; inverted++) {
    r = add_run(inverted ? "negated alignment word over erased codewords, inverted lock"
                         : "negated alignment word over erased codewords",
                splitmix(&plan_rng));
    r->phase = phase_for(inverted ? 900 : 40, 33);
    r->words = 6 * FRAME_WORDS;
    r->invert_all = inverted;
    add_imp(r, IMP_FLIP, frame_pos(r, 2), AW_LEN, 0);
    add_imp(r, IMP_ZERO, frame_pos(r, 2) + CW_LEN, 3 * CW_LEN, 0);
    r->exp_misses = 1;
    r->exp_slips = 0;
  }
}

// An inverted alignment word with 48 failing checks is a miss and with 49 a slip; the slip
// makes the next, normal, word a slip back.
static void add_slip_rule_run(int inverted) {
  char label[96];
  snprintf(label, sizeof(label), "slip rule at 48 and 49 failing checks%s",
           inverted ? ", inverted lock" : "");
  run_t *r = add_run(label, splitmix(&plan_rng));
  r->phase = phase_for(inverted ? 1140 : 250, 60);
  r->words = 6 * FRAME_WORDS;
  r->invert_all = inverted;
  add_imp(r, IMP_FLIP, frame_pos(r, 2), AW_LEN, 0);
  add_imp(r, IMP_CHECKS, frame_pos(r, 2), FRAME_LEN, 48);
  add_imp(r, IMP_FLIP, frame_pos(r, 3), AW_LEN, 0);
  add_imp(r, IMP_CHECKS, frame_pos(r, 3), FRAME_LEN, 49);
  r->truth = 1;
  r->exp_misses = 1;
  r->exp_slips = 2;
}

static void plan_burst(void) {
  run_t *r;

  r = add_run("wrong-sign burst over one alignment word", splitmix(&plan_rng));
  r->phase = phase_for(500, 40);
  r->words = 6 * FRAME_WORDS;
  r->ber = 1e-2;
  add_imp(r, IMP_WRONG, frame_pos(r, 2), AW_LEN, 0);
  r->exp_misses = 1;

  r = add_run("wrong-sign burst over the whole first codeword", splitmix(&plan_rng));
  r->phase = phase_for(1100, 5);
  r->words = 6 * FRAME_WORDS;
  add_imp(r, IMP_WRONG, frame_pos(r, 2), CW_LEN, 0);
  r->exp_misses = 1;

  r = add_run("inverted alignment word in three frames running", splitmix(&plan_rng));
  r->phase = phase_for(0, 0);
  r->words = 8 * FRAME_WORDS;
  r->ber = 1e-2;
  r->gap_prob = 0.05;
  r->gap_max = 8;
  for (int k = 2; k < 5; k++) add_imp(r, IMP_FLIP, frame_pos(r, k), AW_LEN, 0);
  r->exp_misses = 3;

  r = add_run("wrong-sign bursts over four alignment words: loss and relock", splitmix(&plan_rng));
  r->phase = phase_for(1151, 17);
  r->words = 10 * FRAME_WORDS;
  for (int k = 2; k < 6; k++) add_imp(r, IMP_WRONG, frame_pos(r, k) - 7, AW_LEN + 20, 0);
  r->exp_misses = 4;
  r->exp_losses = 1;
  r->exp_locks = 2;
  r->relock_from = frame_pos(r, 5) + AW_LEN + 20;
  r->max_relock_frames = 3.0;

  // The burst inverts the zero bits with the word, so the hunt takes an inverted candidate,
  // PRESYNC misses it and that word is not hunted again: lock comes three frames later.
  r = add_run("wrong-sign burst over codeword 0 of the first frame hunted", splitmix(&plan_rng));
  r->phase = phase_for(600, 20);
  r->words = 6 * FRAME_WORDS;
  add_imp(r, IMP_WRONG, frame_pos(r, 0), CW_LEN, 0);
  r->exp_lock_pair = 20 + 3 * FRAME_WORDS;
  r->max_lock_frames = 0;
}

static void plan_los(void) {
  run_t *r;

  r = add_run("loss of signal for four frames, relock", splitmix(&plan_rng));
  r->phase = phase_for(811, 90);
  r->words = 12 * FRAME_WORDS;
  r->ber = 1e-2;
  r->gap_prob = 0.02;
  r->gap_max = 10;
  add_imp(r, IMP_ZERO, frame_pos(r, 2) + 1000, 4LL * FRAME_LEN + 20000, 0);
  r->exp_losses = 1;
  r->exp_locks = 2;
  r->exp_misses = 4;
  r->relock_from = frame_pos(r, 6) + 21000;
  r->max_relock_frames = 3.0;

  r = add_run("loss of signal for six frames from a frame boundary", splitmix(&plan_rng));
  r->phase = phase_for(1050, 250);
  r->words = 12 * FRAME_WORDS;
  add_imp(r, IMP_ZERO, frame_pos(r, 2), 6LL * FRAME_LEN, 0);
  r->exp_losses = 1;
  r->exp_locks = 2;
  r->relock_from = frame_pos(r, 8);
  r->max_relock_frames = 3.0;

  r = add_run("loss of signal shorter than N_LOSS frames", splitmix(&plan_rng));
  r->phase = phase_for(5, 5);
  r->words = 8 * FRAME_WORDS;
  add_imp(r, IMP_ZERO, frame_pos(r, 2) + 1000, 3LL * FRAME_LEN, 0);
  r->exp_losses = 0;
  r->exp_misses = 3;
}

static void plan_fake(void) {
  for (int i = 0; i < 6; i++) {
    char label[96];
    int offset = range_rand(&plan_rng, 0, LANES - 1);
    snprintf(label, sizeof(label), "alignment patterns in the payload, offset %d", offset);
    run_t *r = add_run(label, splitmix(&plan_rng));
    r->phase = phase_for(offset, range_rand(&plan_rng, 0, 255));
    r->words = 10 * FRAME_WORDS;
    r->fakes = 1 + i % 3;
    r->ber = (i & 1) ? 1e-2 : 0.0;
    r->invert_all = i == 5;
    r->exp_misses = 0;
  }

  // A pattern at the start of a codeword is followed by three true codewords.
  for (int i = 0; i < 2; i++) {
    char label[96];
    int offset = range_rand(&plan_rng, 0, LANES - 1);
    snprintf(label, sizeof(label), "alignment patterns at codeword starts, offset %d", offset);
    run_t *r = add_run(label, splitmix(&plan_rng));
    r->phase = phase_for(offset, range_rand(&plan_rng, 0, 255));
    r->words = 10 * FRAME_WORDS;
    r->fakes = 2 + i;
    r->fake_cw_start = 1;
    r->ber = i ? 1e-2 : 0.0;
    r->exp_misses = 0;
  }

  // The pattern sits in the same word as the true one, at a lower offset, in every frame,
  // and the stream starts just after an alignment word.
  run_t *r = add_run("alignment pattern ahead of the true word in every frame", splitmix(&plan_rng));
  r->phase = phase_for(1000, 255);
  r->words = 10 * FRAME_WORDS;
  r->fake_tail_every = 1;
  r->ber = 1e-2;
  r->exp_misses = 0;
}

static void plan_limits(void) {
  run_t *r;

  r = add_run("fr_thresh 0: exact word locks, one error is a miss, 128 is a slip",
              splitmix(&plan_rng));
  r->thresh = 0;
  r->phase = phase_for(17, 100);
  r->words = 7 * FRAME_WORDS;
  add_imp(r, IMP_AW_ERRORS, frame_pos(r, 3), AW_LEN, 1);
  add_imp(r, IMP_INVERT, frame_pos(r, 4), 1LL << 40, 0);
  r->exp_misses = 1;
  r->exp_slips = 1;
  r->exp_lock_pair = 100 + FRAME_WORDS;

  r = add_run("fr_thresh 24: 24 errors hit, 25 miss, 104 is an inverted hit", splitmix(&plan_rng));
  r->phase = phase_for(1151, 1);
  r->words = 8 * FRAME_WORDS;
  add_imp(r, IMP_AW_ERRORS, frame_pos(r, 0), AW_LEN, 24);
  add_imp(r, IMP_AW_ERRORS, frame_pos(r, 1), AW_LEN, 24);
  add_imp(r, IMP_AW_ERRORS, frame_pos(r, 2), AW_LEN, 25);
  add_imp(r, IMP_AW_ERRORS, frame_pos(r, 3), AW_LEN, 104);
  add_imp(r, IMP_INVERT, frame_pos(r, 4), 1LL << 40, 0);
  add_imp(r, IMP_AW_ERRORS, frame_pos(r, 4), AW_LEN, 24);
  add_imp(r, IMP_AW_ERRORS, frame_pos(r, 5), AW_LEN, 25);
  add_imp(r, IMP_AW_ERRORS, frame_pos(r, 6), AW_LEN, 24);
  r->exp_lock_pair = 1 + FRAME_WORDS;
  r->exp_misses = 3;
  r->exp_slips = 1;

  // Every offset 32g is a candidate here, and one whose zero bits overlap most of the true
  // ones can pass, so the lock depends on the payload and only the reference is followed.
  r = add_run("fr_thresh 127: every window hits", splitmix(&plan_rng));
  r->thresh = 127;
  r->phase = phase_for(900, 3);
  r->words = 4 * FRAME_WORDS;
  r->truth = 0;
  r->exp_locks = -1;
  r->max_lock_frames = 0;

  r = add_run("fr_thresh 64: an all-zero window hits both ways", splitmix(&plan_rng));
  r->thresh = 64;
  r->phase = phase_for(300, 3);
  r->words = 4 * FRAME_WORDS;
  add_imp(r, IMP_ZERO, 0, 1LL << 40, 0);
  r->truth = 0;
  r->exp_locks = -1;
  r->exp_misses = -1;
  r->exp_lock_pair = FRAME_WORDS;
  r->max_lock_frames = 0;

  for (int n = 0; n <= 7; n += 1) {
    char label[96];
    if (n != 0 && n != 1 && n != 3 && n != 7) continue;
    snprintf(label, sizeof(label), "n_lock %d", n);
    r = add_run(label, splitmix(&plan_rng));
    r->n_lock = n;
    r->phase = phase_for(450, 20);
    r->words = (long long)(max_int(n, 1) + 3) * FRAME_WORDS;
    r->gap_prob = 0.03;
    r->gap_max = 3;
    r->max_lock_frames = 0;
    r->exp_lock_pair = 20 + (long long)(max_int(n, 1) - 1) * FRAME_WORDS;
  }

  for (int n = 0; n <= 7; n += 1) {
    char label[96];
    if (n != 0 && n != 1 && n != 2 && n != 7) continue;
    int need = max_int(n, 1);
    snprintf(label, sizeof(label), "n_loss %d: %d misses held, %d lost", n, need - 1, need);
    r = add_run(label, splitmix(&plan_rng));
    r->n_loss = n;
    r->phase = phase_for(1000, 60);
    r->words = (long long)(2 * need + 8) * FRAME_WORDS;
    // need - 1 misses, a good frame, then need misses
    for (int k = 0; k < need - 1; k++) add_imp(r, IMP_AW_ERRORS, frame_pos(r, 2 + k), AW_LEN, 40);
    int second = 2 + need;
    for (int k = 0; k < need; k++)
      add_imp(r, IMP_AW_ERRORS, frame_pos(r, second + k), AW_LEN, 60);
    r->exp_misses = 2 * need - 1;
    r->exp_losses = 1;
    r->exp_locks = 2;
    r->exp_loss_pair = 60 + (long long)(second + need - 1) * FRAME_WORDS;
    r->relock_from = frame_pos(r, second + need - 1) + AW_LEN;
    r->max_relock_frames = 3.0;
  }

  for (int inverted = 0; inverted < 2; inverted++) {
    r = add_run(inverted ? "zero bits: 23 read as 1 refused, 22 taken, inverted stream"
                         : "zero bits: 23 read as 1 refused, 22 taken",
                splitmix(&plan_rng));
    r->phase = phase_for(inverted ? 1150 : 700, 20);
    r->words = 5 * FRAME_WORDS;
    r->invert_all = inverted;
    add_imp(r, IMP_ZERO_ONES, frame_pos(r, 0), ZERO_BITS, 23);
    add_imp(r, IMP_ZERO_ONES, frame_pos(r, 1), ZERO_BITS, 22);
    r->exp_lock_pair = 20 + 2 * FRAME_WORDS;
  }

  // A pattern 288 lanes ahead of the true word, in the same pair, is refused in its own group
  // and leaves the true word to a higher one.
  r = add_run("pattern ahead of the alignment word in the same pair", splitmix(&plan_rng));
  r->phase = phase_for(1000, 20);
  r->words = 5 * FRAME_WORDS;
  r->fake_tail_frame = frame_pos(r, 0) / FRAME_LEN - 1;
  r->exp_lock_pair = 20 + FRAME_WORDS;
}

static void plan_random(int count) {
  for (int i = 0; i < count; i++) {
    char label[96];
    snprintf(label, sizeof(label), "random mix %d", i);
    run_t *r = add_run(label, splitmix(&plan_rng));
    r->thresh = range_rand(&plan_rng, 12, 32);
    r->n_lock = range_rand(&plan_rng, 1, 4);
    r->n_loss = range_rand(&plan_rng, 1, 5);
    r->phase = phase_for(range_rand(&plan_rng, 0, LANES - 1), range_rand(&plan_rng, 0, 255));
    r->words = range_rand(&plan_rng, 10, 16) * (long long)FRAME_WORDS;
    r->ber = unit_rand(&plan_rng) * 5e-2;
    r->gap_prob = unit_rand(&plan_rng) * 0.2;
    r->gap_max = range_rand(&plan_rng, 1, 30);
    r->invert_all = (int)(splitmix(&plan_rng) & 1);
    r->fakes = range_rand(&plan_rng, 0, 1);
    int nimp = range_rand(&plan_rng, 1, 6);
    long long span = r->words * LANES;
    for (int m = 0; m < nimp; m++) {
      int kind = range_rand(&plan_rng, 0, 4);
      long long start = r->phase + (long long)(unit_rand(&plan_rng) * (double)span);
      long long len;
      if (kind == IMP_AW_ERRORS) {
        start = (start / FRAME_LEN) * FRAME_LEN;
        add_imp(r, kind, start, AW_LEN, range_rand(&plan_rng, 0, AW_LEN));
        continue;
      }
      if (splitmix(&plan_rng) & 1) start = (start / FRAME_LEN) * FRAME_LEN;
      if (kind == IMP_INVERT && (splitmix(&plan_rng) & 1)) len = 1LL << 40;
      else if (splitmix(&plan_rng) % 4 == 0) len = range_rand(&plan_rng, 1, 3 * FRAME_LEN / 2);
      else len = range_rand(&plan_rng, 1, 3 * CW_LEN);
      add_imp(r, kind, start, len, 0);
    }
    // A lock at the first hit, a false slip at a high error rate and a miss that the rules
    // take for a slip are all allowed here, so only the frame grid is checked.
    r->truth = (r->n_lock >= 2) ? 1 : 0;
    r->exp_slips = -1;
    r->exp_losses = -1;
    r->exp_locks = -1;
    r->max_lock_frames = 0;
  }
}

// DPI
// The simulator may build this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

int fm_begin(const char *test, int seed) {
  code_init();
  snprintf(test_name, sizeof(test_name), "%s", test);
  plan_rng = 0x5eed0000ULL + (uint64_t)seed;
  nruns = 0;
  errors = 0;
  checks = 0;
  if (!frame_bits) {
    frame_bits = (uint8_t *)malloc(FRAME_LEN);
    cache_llr[0] = (int8_t *)malloc(FRAME_LEN);
    cache_llr[1] = (int8_t *)malloc(FRAME_LEN);
  }
  if (!strcmp(test, "lock")) plan_lock();
  else if (!strcmp(test, "hold")) plan_hold();
  else if (!strcmp(test, "inverted")) plan_inverted();
  else if (!strcmp(test, "slip")) plan_slip();
  else if (!strcmp(test, "burst")) plan_burst();
  else if (!strcmp(test, "los")) plan_los();
  else if (!strcmp(test, "fake")) plan_fake();
  else if (!strcmp(test, "limits")) plan_limits();
  else if (!strcmp(test, "random")) plan_random(16);
  else FAIL("unknown test %s", test);
  return nruns;
}

int fm_run_start(int index, int *thresh, int *n_lock, int *n_loss) {
  run = &runs[index];
  *thresh = run->thresh;
  *n_lock = run->n_lock;
  *n_loss = run->n_loss;
  cache_frame[0] = cache_frame[1] = -1;
  memset(&fm, 0, sizeof(fm));
  q_head = q_count = 0;
  pairs = 0;
  first_lock_pair = last_loss_pair = relock_pair = -1;
  n_locks = n_losses = n_slips = n_misses = max_mismatch = lock_checks = 0;
  frames_released = 0;
  truth_errors = 0;
  gen_bits = gen_errors = 0;
  words_out = 0;
  have_prev = 0;
  gap_rng = run->seed ^ 0xa5a5a5a5ULL;
  gap_left = (int)(splitmix(&gap_rng) % 3);
  return 0;
}

// One cycle of input. Returns 0 once the stream has ended, else 1, plus 2 when the word
// completes a pair whose result the design must show LATENCY cycles later.
int fm_cycle(int *valid, svBitVecVal *llr) {
  *valid = 0;
  if (words_out >= run->words) return 0;
  if (gap_left > 0) {
    gap_left--;
    return 1;
  }
  read_line(run->phase + words_out * LANES, cur_word, LANES);
  pack_word(cur_word, llr);
  *valid = 1;
  words_out++;
  if (run->gap_prob > 0 && unit_rand(&gap_rng) < run->gap_prob)
    gap_left = range_rand(&gap_rng, 1, run->gap_max);

  int ret = 1;
  if (have_prev) {
    if (q_count >= QUEUE) {
      FAIL("expectation queue overflow");
      exit(1);
    }
    framer_pair(prev_word, cur_word, &queue[(q_head + q_count) % QUEUE]);
    q_count++;
    pairs++;
    ret |= 2;
  }
  memcpy(prev_word, cur_word, sizeof(prev_word));
  have_prev = 1;
  return ret;
}

int fm_expect(int *rel, int *sof, int *sos, int *word, int *locked, int *inverted, int *ev_lock,
              int *ev_loss, int *ev_slip, svBitVecVal *llr) {
  if (q_count == 0) return 0;
  expect_t *e = &queue[q_head];
  q_head = (q_head + 1) % QUEUE;
  q_count--;
  *rel = e->rel;
  *sof = e->sof;
  *sos = e->sos;
  *word = e->word;
  *locked = e->locked;
  *inverted = e->inverted;
  *ev_lock = e->ev_lock;
  *ev_loss = e->ev_loss;
  *ev_slip = e->ev_slip;
  if (e->rel) pack_word(e->llr, llr);
  return 1;
}

static void expect_count(const char *what, int want, int got) {
  if (want < 0) return;
  checks++;
  if (want != got) FAIL("%s: %s %d, rules give %d", run->label, what, got, want);
}

// Scenario checks on the reference framer against the channel that was generated.
int fm_run_end(void) {
  int before = errors;
  double lock_frames = (first_lock_pair >= 0) ? (first_lock_pair + 2) / (double)FRAME_WORDS : -1;

  printf("run: %s: lock after %.2f frames, %d locks, %d losses, %d slips, %d misses, %lld frames "
         "released\n",
         run->label, lock_frames, n_locks, n_losses, n_slips, n_misses, frames_released);
  if (run->truth < 2) {
    printf("run: %s: T %d, n_lock %d, n_loss %d, BER %.3g, gaps %.2f up to %d, inverted %d, "
           "%d payload patterns a frame, %lld words\n",
           run->label, run->thresh, run->n_lock, run->n_loss, run->ber, run->gap_prob,
           run->gap_max, run->invert_all, run->fakes, run->words);
    for (int m = 0; m < run->nimp; m++) {
      const imp_t *im = &run->imp[m];
      printf("run: %s: impairment %d at word %.1f for %lld LLRs (%d)\n", run->label, im->kind,
             (double)(im->start - run->phase) / LANES, im->len, im->param);
    }
  }

  checks++;
  if (truth_errors) FAIL("%s: %d released frames disagree with the channel", run->label, truth_errors);
  expect_count("slips", run->exp_slips, n_slips);
  expect_count("losses", run->exp_losses, n_losses);
  expect_count("misses", run->exp_misses, n_misses);
  expect_count("locks", run->exp_locks, n_locks);
  if (run->max_lock_frames > 0) {
    checks++;
    if (first_lock_pair < 0 || lock_frames > run->max_lock_frames)
      FAIL("%s: no lock within %.1f frames (%.2f)", run->label, run->max_lock_frames, lock_frames);
  }
  if (run->exp_lock_pair >= 0) {
    checks++;
    if (first_lock_pair != run->exp_lock_pair)
      FAIL("%s: lock at pair %lld, rules give %lld", run->label, first_lock_pair,
           run->exp_lock_pair);
  }
  if (run->exp_loss_pair >= 0) {
    checks++;
    if (last_loss_pair != run->exp_loss_pair)
      FAIL("%s: loss at pair %lld, rules give %lld", run->label, last_loss_pair,
           run->exp_loss_pair);
  }
  if (run->relock_from >= 0) {
    long long from_word = (run->relock_from - run->phase + LANES - 1) / LANES;
    double relock = (relock_pair >= 0) ? (relock_pair + 2 - from_word) / (double)FRAME_WORDS : -1;
    printf("run: %s: relock %.2f frames after the channel recovered\n", run->label, relock);
    checks++;
    if (relock_pair < 0 || relock > run->max_relock_frames)
      FAIL("%s: no relock within %.1f frames (%.2f)", run->label, run->max_relock_frames, relock);
  }
  if (run->hold_report) {
    long long held = frames_released;
    printf("hold: %lld frames released in one lock at measured hard-decision error rate %.4e, "
           "%d losses, %d misses in %d checks, worst alignment word %d mismatches against "
           "T = %d\n",
           held, gen_bits ? (double)gen_errors / (double)gen_bits : 0.0, n_losses, n_misses,
           lock_checks, max_mismatch, run->thresh);
    checks++;
    if (held < 1000 || n_losses != 0) FAIL("%s: lock not held for 1000 frames", run->label);
  }
  return errors - before;
}

int fm_errors(void) { return errors; }

int fm_checks(void) { return checks; }

#ifdef __cplusplus
}
#endif
