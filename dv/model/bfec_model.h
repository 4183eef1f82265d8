#ifndef BFEC_MODEL_H
#define BFEC_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* FRAME SIZES (bit arrays hold one bit per byte, LLRs are positive for a 0) */
#define BFEC_LANES 1152
#define BFEC_FRAME_WORDS 256
#define BFEC_ROWS 512
#define BFEC_COLS 512
#define BFEC_INFO_COLS 479
#define BFEC_BLOCK_BITS (BFEC_ROWS * BFEC_COLS)
#define BFEC_LINE_BITS (BFEC_LANES * BFEC_FRAME_WORDS)
#define BFEC_PAYLOAD_BITS 244096
#define BFEC_INNER_N 288
#define BFEC_INNER_K 256
#define BFEC_INNER_M 32
#define BFEC_SC_N 1024
#define BFEC_OUTER_CW 16
#define BFEC_OUTER_N 15328
#define BFEC_BEATS 239
#define BFEC_BEAT_BITS 1024

/* INNER CODE */
void bfec_ldpc_encode(const unsigned char *info /*[256]*/, unsigned char *line /*[288]*/);
void bfec_ldpc_decode(const signed char *llr /*[288], line order*/, signed char *post /*[256]*/,
                      unsigned char *ch_sign /*[256]*/, int *unsat);

/* STAIRCASE COMPONENT CODE */
long long bfec_sc_syndrome(const unsigned char *bits /*[1024]*/);
int bfec_sc_decode(long long syn, int *pos /*[3]*/);
void bfec_sc_encode(const unsigned char *prev /*[262144]*/, unsigned char *block /*[262144]*/);

/* OUTER CODE */
void bfec_outer_syndromes(const unsigned char *bits /*[15328]*/, int *syn /*[4]: S1,S3,S5,S7*/);
int bfec_outer_decode(const int *syn /*[4]*/, int *pos /*[4]*/);
/* Register length, 0 to 7, that Berlekamp-Massey reaches on the syndromes. A word with a length
   above 4 fails. */
int bfec_outer_length(const int *syn /*[4]*/);

/* TRANSMITTER */
void bfec_tx_reset(void);
void bfec_tx_frame(int mfc, int status, int start, const unsigned char *payload /*[244096]*/,
                   unsigned char *block /*[262144]*/, unsigned char *line /*[294912]*/);

/* CHANNEL */
/* BPSK with unit amplitude (bit 0 sent as +1), Gaussian noise set so that the hard decisions of
   the quantized LLRs have error rate pre_ber, LLR = clamp(round(12 y), -15, 15). One seed gives
   the same LLRs from run to run. */
void bfec_chan_awgn(const unsigned char *line /*[294912]*/, double pre_ber, unsigned int seed,
                    signed char *llr /*[294912]*/);

/* IMPAIRMENTS on a stream of LLRs; an impairment covers stream positions start..start+length-1.
   BURST: saturated wrong sign (-16 for a sent 0, +15 for a sent 1). ERASURE, LOS: zero LLRs.
   SLIP: negated LLRs over the region (-16 becomes +15), so the region's end is the slip-back.
   llr and line hold stream positions base..base+count-1. */
enum { BFEC_IMP_BURST = 0, BFEC_IMP_ERASURE = 1, BFEC_IMP_SLIP = 2, BFEC_IMP_LOS = 3 };

typedef struct {
    int kind;
    long long start;
    long long length;
} bfec_imp_t;

void bfec_imp_apply(signed char *llr, const unsigned char *line /* sent bits */, long long base,
                    long long count, const bfec_imp_t *imp, int imp_count);

/* RECEIVER */
/* One frame-level instance for the testbench. It takes every valid input word in order and
   releases expected output frames in order, as the payload port would carry them with no output
   buffer drop. A frame comes out once its block is final, about six frames after its input. */

/* Counter numbers for bfec_rx_counter, fixed */
enum {
    BFEC_CNT_WORDS = 0,             /* valid input words */
    BFEC_CNT_LOCKS = 1,             /* lock events */
    BFEC_CNT_LOSSES = 2,
    BFEC_CNT_SLIPS = 3,
    BFEC_CNT_FRAMES_RELEASED = 4,   /* frames released by the framer */
    BFEC_CNT_FRAMES_IN = 5,         /* frames through the inner decoder */
    BFEC_CNT_INNER_CORR = 6,        /* information bits whose hard bit differs from the channel */
    BFEC_CNT_BURST_CW = 7,          /* codewords marked unreliable by the burst rule */
    BFEC_CNT_START_FLAGS = 8,       /* blocks whose header field reads as stream start */
    BFEC_CNT_SC_FLIPS = 9,          /* bits flipped by staircase commits */
    BFEC_CNT_VETOES = 10,           /* vetoed decodes, not stale */
    BFEC_CNT_SC_FAILS = 11,         /* component decodes that failed */
    BFEC_CNT_STALE = 12,
    BFEC_CNT_REPLAYS = 13,          /* replayed codes */
    BFEC_CNT_UNREPLAYED = 14,
    BFEC_CNT_REFUSED = 15,          /* refused candidates, not stale */
    BFEC_CNT_ABSENT_PASSES = 16,
    BFEC_CNT_QUEUE_OVERFLOW = 17,   /* delta queue past four entries: the refusal rule failed */
    BFEC_CNT_OUTER_CORR = 18,
    BFEC_CNT_OUTER_FAIL_CW = 19,    /* outer codewords not corrected */
    BFEC_CNT_CONSISTENCY_FAIL = 20,
    BFEC_CNT_UNCORRECTABLE = 21,    /* frames out with tuser set */
    BFEC_CNT_FRAMES_OUT = 22,
    BFEC_CNT_OUTER_LONG = 23,       /* outer codewords whose register length exceeds four */
    BFEC_RX_COUNTERS = 24
};

/* Empties the receiver and restores the configuration defaults. */
void bfec_rx_reset(void);
void bfec_rx_config(int fr_thresh, int n_lock, int n_loss, int rel_thresh, int n_burst);

/* 1 (default): window passes cycle by cycle as the design runs them. 0: idealized passes in
   which every decode commits at once. Kept across bfec_rx_reset. */
void bfec_rx_exact_window(int exact);

/* One valid input word, lane l in llr[l]. */
void bfec_rx_push_word(const signed char *llr /*[1152]*/);

/* The input has ended: the last frame is finished without a right neighbour and the held
   blocks slide out, as after a loss of lock. */
void bfec_rx_end_input(void);

/* Expected output frames waiting. */
int bfec_rx_frames(void);

/* Takes the next frame: descrambled payload bits, tuser and the multiframe counter used to
   descramble it. Returns 0 when none is waiting. */
int bfec_rx_pop_frame(unsigned char *payload /*[244096]*/, int *tuser, int *mfc);

/* Takes the next beat of the next frame as 32 words, bit b of word w is payload bit
   1024 * beat + 32 w + b. last is set on beat 238, tuser only there. Returns 0 when none. */
int bfec_rx_pop_beat(unsigned int *data /*[32]*/, int *last, int *tuser);

long long bfec_rx_counter(int id);

/* Framer state (0 HUNT, 1 PRESYNC, 2 LOCK), lane offset and polarity. */
int bfec_rx_state(int *offset, int *polarity);

#ifdef __cplusplus
}
#endif

#endif
