// Frame format, configuration and the streams between receive units.
package bfec_pkg;

  // FRAME
  localparam int unsigned LANES = 1152;  // LLRs per input word
  localparam int unsigned LLR_W = 5;
  localparam int unsigned FRAME_CYCLES = 256;  // valid input words per frame
  localparam int unsigned CW_PER_CYCLE = 4;
  localparam int unsigned CW_PER_FRAME = 1024;
  localparam int unsigned ROWS = 512;
  localparam int unsigned COLS = 512;
  localparam int unsigned INFO_COLS = 479;
  localparam int unsigned ROWS_PER_CYCLE = 2;

  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COL_W = $clog2(COLS);
  localparam int unsigned WORD_IDX_W = $clog2(FRAME_CYCLES);

  // INNER CODE
  localparam int unsigned INNER_N = 288;
  localparam int unsigned INNER_K = 256;
  localparam int unsigned INNER_M = 32;
  localparam int unsigned POST_W = 8;  // posterior LLR, saturates at +-127
  localparam int unsigned UNSAT_W = 6;  // unsatisfied check count, 0..32

  // STAIRCASE COMPONENT CODE
  localparam int unsigned SC_N = 1024;
  localparam int unsigned SC_PAR = 33;
  localparam int unsigned SC_POS_W = 10;
  localparam int unsigned SC_T = 3;
  localparam int unsigned SYN_W = 33;  // S1, S3, S5 over GF(2^11)

  // OUTER CODE
  localparam int unsigned OUTER_CW = 16;
  localparam int unsigned OUTER_ROWS = 32;
  localparam int unsigned OUTER_N = 15328;
  localparam int unsigned OUTER_PAR = 56;
  localparam int unsigned OUTER_PAR_COL = 423;  // parity sits in row 31 of the codeword
  localparam int unsigned OUTER_T = 4;
  localparam int unsigned OUTER_POS_W = 14;

  // HEADER
  localparam int unsigned HDR_BITS = 256;  // row 0, columns 0..255
  localparam int unsigned AW_W = 128;
  localparam logic [AW_W-1:0] ALIGN_WORD = 128'h37bf_42e8_1b77_6557_1f0c_8c43_8c29_6d52;
  localparam int unsigned HDR_MFC_LSB = 128;
  localparam int unsigned MFC_W = 16;
  localparam int unsigned HDR_STATUS_LSB = 144;
  localparam int unsigned STATUS_W = 8;
  localparam int unsigned HDR_START_LSB = 152;
  localparam int unsigned START_W = 16;
  localparam logic [START_W-1:0] START_PATTERN = 16'haaaa;  // 0101... in line order
  localparam int unsigned START_MAX_MISMATCH = 3;

  // PAYLOAD AND OUTPUT
  localparam int unsigned PAYLOAD_BITS = 244_096;
  localparam int unsigned AXIS_W = 1024;
  localparam int unsigned AXIS_KEEP_W = AXIS_W / 8;
  localparam int unsigned BEATS_PER_FRAME = 239;
  localparam int unsigned LAST_BEAT_BITS = 384;

  // SCRAMBLER: additive PRBS31, x^31 + x^28 + 1, restarted every frame
  localparam int unsigned PRBS_W = 31;
  localparam int unsigned PRBS_TAP = 28;

  // WINDOW
  localparam int unsigned BANKS = 32;
  localparam int unsigned TILE = 16;  // a tile is 16 x 16 bits
  localparam int unsigned TILE_BITS = TILE * TILE;
  localparam int unsigned TILES = ROWS / TILE;
  localparam int unsigned TILE_W = $clog2(TILES);
  localparam int unsigned BLOCK_SLOTS = 7;
  localparam int unsigned SYN_SLOTS = 7;
  localparam int unsigned WINDOW_BLOCKS = 5;
  localparam int unsigned DECODERS = 10;
  localparam int unsigned CODES_PER_SET_CYCLE = 5;
  localparam int unsigned STRIPE_CODES = 16;
  localparam int unsigned PASS_MAX_CYCLES = 250;
  localparam int unsigned ABSENT_PASS_CYCLES = 256;  // pass spacing while no block arrives
  localparam int unsigned BCH_LOC_LAT = 12;  // syndrome in to positions out
  localparam int unsigned RAM_ADDR_PLANE = 32;  // reliability plane offset in a bank

  // WINDOW RESET AND BLOCK STROBE COPIES
  // The window takes one registered copy of its reset for its own logic, each part and each
  // component decoder, and one copy of each block strobe per load group. All copies of a
  // signal carry the same value in every cycle.
  localparam int unsigned WIN_RST_TOP = 0;
  localparam int unsigned WIN_RST_SCHED = 1;
  localparam int unsigned WIN_RST_SYN = 2;
  localparam int unsigned WIN_RST_REC = 3;
  localparam int unsigned WIN_RST_COMMIT = 4;
  localparam int unsigned WIN_RST_TRACK = 5;
  localparam int unsigned WIN_RST_DQ = 6;
  localparam int unsigned WIN_RST_MEM = 7;
  localparam int unsigned WIN_RST_DRAIN = 8;
  localparam int unsigned WIN_RST_DEC = 9;  // first of DECODERS copies
  localparam int unsigned WIN_RST_COPIES = WIN_RST_DEC + DECODERS;

  localparam int unsigned BLK_START_SLOT = 0;  // slot assignment
  localparam int unsigned BLK_START_PASS = 1;  // pass launch
  localparam int unsigned BLK_START_COPIES = 2;
  localparam int unsigned BLK_DONE_PASS = 0;  // pass launch and the frame event
  localparam int unsigned BLK_DONE_CSYN = 1;  // column syndrome slot
  localparam int unsigned BLK_DONE_COPIES = 2;

  // CONFIGURATION DEFAULTS
  localparam int unsigned FR_THRESH_W = 7;
  localparam int unsigned FR_THRESH_DEF = 24;
  localparam int unsigned FR_COUNT_W = 3;
  localparam int unsigned N_LOCK_DEF = 2;
  localparam int unsigned N_LOSS_DEF = 4;
  localparam int unsigned REL_THRESH_W = 7;
  localparam int unsigned REL_THRESH_DEF = 24;
  localparam int unsigned N_BURST_DEF = 10;  // saturated LLRs in a run
  localparam int unsigned UNSAT_HEAVY = 20;  // failed checks that mark a codeword and its neighbours

  // TYPES
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [POST_W-1:0] post_t;
  typedef logic [SYN_W-1:0] syn_t;

  typedef struct packed {
    logic                     rx_en;
    logic [FR_THRESH_W-1:0]   fr_thresh;  // accepted mismatches
    logic [FR_COUNT_W-1:0]    n_lock;  // consecutive hits to lock
    logic [FR_COUNT_W-1:0]    n_loss;  // consecutive misses to lose lock
    logic [REL_THRESH_W-1:0]  rel_thresh;
    logic [UNSAT_W-1:0]       n_burst;
  } rx_cfg_t;

  localparam rx_cfg_t RX_CFG_DEF = '{
      rx_en: 1'b1,
      fr_thresh: FR_THRESH_W'(FR_THRESH_DEF),
      n_lock: FR_COUNT_W'(N_LOCK_DEF),
      n_loss: FR_COUNT_W'(N_LOSS_DEF),
      rel_thresh: REL_THRESH_W'(REL_THRESH_DEF),
      n_burst: UNSAT_W'(N_BURST_DEF)
  };

  // framer to inner decoder, one frame-aligned word
  typedef struct packed {
    logic sof;  // first word of a frame
    logic sos;  // the frame is the first of a stream
    logic [WORD_IDX_W-1:0] word;  // word index in the frame
  } word_tag_t;

  // inner decoder to handoff, one codeword
  typedef struct packed {
    logic [UNSAT_W-1:0] unsat;  // checks failed by the channel hard decisions
    logic [INNER_K-1:0] ch_sign;  // channel hard decision of each information bit
    post_t [INNER_K-1:0] post;
  } ldpc_cw_t;

  // handoff to window: one plane of one tile row, tiles already in bank order
  typedef struct packed {
    logic rel;  // 0 data plane, 1 reliability plane
    logic [TILE_W-1:0] tile_row;
    logic [BANKS-1:0][TILE_BITS-1:0] bank;
  } tile_wr_t;

  // handoff to window: syndrome of one arriving row, positions 512..1023
  typedef struct packed {
    logic [ROW_W-1:0] row;
    syn_t syn;
  } row_syn_t;

  // handoff to window: column syndromes of a finished block, 32 codes at a time
  typedef struct packed {
    logic [$clog2(ROWS/BANKS)-1:0] group;  // codes 32*group .. 32*group+31
    logic [BANKS-1:0][SYN_W-1:0] syn;
  } col_syn_t;

  // handoff to window: block start
  typedef struct packed {
    logic sos;  // first block of a stream after lock
    logic start_flag;  // the header's stream-start field read as set
  } blk_info_t;

  // component decoder result
  typedef struct packed {
    logic fail;
    logic [1:0] count;  // errors found, 0..3
    logic [SC_T-1:0][SC_POS_W-1:0] pos;  // positions, first count entries valid
  } bch_loc_t;

  // window drain, two rows of a final block
  typedef struct packed {
    logic sob;  // first row pair of the block
    logic eob;  // last row pair of the block
    logic chk_skip;  // the block's row codes were never decoded
    logic [ROW_W-2:0] pair;  // rows 2*pair and 2*pair+1
    logic [1:0][COLS-1:0] row;  // row[0] is row 2*pair, bit c is column c
    logic [1:0][SYN_W-1:0] syn;  // final syndromes of the row codes, syn[0] for row 2*pair
  } drain_t;

  // outer decoder result for one codeword
  typedef struct packed {
    logic [$clog2(OUTER_CW)-1:0] cw;
    logic fail;
    logic [2:0] count;
    logic [OUTER_T-1:0][OUTER_POS_W-1:0] pos;  // bit index in the codeword, row-major
  } outer_res_t;

  // FUNCTIONS

  // Scrambler state at the first payload bit of a frame.
  function automatic logic [PRBS_W-1:0] prbs_seed(input logic [MFC_W-1:0] mfc);
    return {mfc, ~mfc[PRBS_W-MFC_W-1:0]};
  endfunction

  // Header field of the stream-start flag: set when at most START_MAX_MISMATCH bits differ.
  function automatic logic start_flag_set(input logic [START_W-1:0] field);
    return $countones(field ^ START_PATTERN) <= START_MAX_MISMATCH;
  endfunction

endpackage
