// Staircase window constants, pipeline records and syndrome-column tables.
package bfec_sc_win_pkg;
  import bfec_pkg::*;
  import bfec_gf_pkg::*;

  // SIZES
  localparam int unsigned WIN_SLOTS = BLOCK_SLOTS;  // block and syndrome slots, index mod 7
  localparam int unsigned SLOT_W = $clog2(WIN_SLOTS);
  localparam int unsigned DEC_LANES = DECODERS / CODES_PER_SET_CYCLE;
  localparam int unsigned LANE_CODES = CODES_PER_SET_CYCLE;
  localparam int unsigned CODE_W = ROW_W;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ENTRIES = ROWS / BANKS;  // syndrome entries per bank and slot
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned TILE_ADDR_W = 6;
  localparam int unsigned Y_W = $clog2(STRIPE_CODES);
  localparam int unsigned PASS_SETS = 4;  // sets j-3 .. j
  localparam int unsigned OFS_W = 2;  // set offset from j-3
  localparam int unsigned POS_SIDE_BIT = SC_POS_W - 1;  // position bit that selects row or column part
  localparam int unsigned SIDES = 2;  // 0 row tiles of B(i), 1 column tiles of B(i-1)

  // SCHEDULE
  localparam int unsigned STREAM_CODES = 2 * ROWS;  // both halves of one lane
  localparam int unsigned PASS_STRIPES = STREAM_CODES / STRIPE_CODES;
  localparam int unsigned REPLAY_STRIPES = 6;
  localparam int unsigned Q_W = 7;  // lane stripe number
  localparam int unsigned K_W = 11;  // lane stream code
  localparam int unsigned TAU_W = 9;  // cycle within a pass
  localparam int unsigned REPLAY_SNAPSHOT = 190;  // cycle at which the replay list is taken

  // PIPELINE TIMING, cycles after the issue of a code or after the last issue e(q) of a stripe
  localparam int unsigned LAT_DEC_IN = 2;
  localparam int unsigned LAT_LOC = LAT_DEC_IN + BCH_LOC_LAT;
  localparam int unsigned LAT_FEED = 19;  // first commit stage
  localparam int unsigned LAT_COMMIT = 21;  // commit decision
  localparam int unsigned REL_READ = LAT_LOC;
  localparam int unsigned REL_LOOKUP = LAT_LOC + 1;
  localparam int unsigned RMW_READ = 15;  // after e(q+2)
  localparam int unsigned RMW_WRITE = 16;
  localparam int unsigned PASS_TAIL = 26;  // last pass cycle after e(q_last)
  localparam int unsigned DRAIN_START = PASS_MAX_CYCLES;
  localparam int unsigned DRAIN_CYCLES = ROWS / ROWS_PER_CYCLE;
  localparam int unsigned PASS_SPACING = ABSENT_PASS_CYCLES;

  // DELTA QUEUES
  localparam int unsigned DQ_DEPTH = 4;
  localparam int unsigned DQ_CROSS = SC_T;  // crossing targets one bank takes per cycle
  localparam int unsigned DQ_CNT_W = $clog2(DQ_DEPTH + 1);
  localparam int unsigned CROSS_DELTAS = DECODERS * SC_T;

  // TYPES
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [OFS_W-1:0] ofs_t;
  typedef logic [CODE_W-1:0] code_t;

  // one syndrome delta aimed at a code of a slot
  typedef struct packed {
    logic  valid;
    slot_t slot;
    code_t code;
    syn_t  value;
  } delta_t;

  // one delta queue entry
  typedef struct packed {
    logic valid;
    slot_t slot;
    logic [ENTRY_W-1:0] entry;
    syn_t value;
  } dq_entry_t;

  // one issued code
  typedef struct packed {
    logic  valid;
    ofs_t  ofs;
    code_t code;
  } issue_t;

  // stripe event of both lanes
  typedef struct packed {
    logic valid;  // a stripe whose codes issue (not a trailing window)
    logic [Q_W-1:0] q;
    logic half;  // 0 first, 1 second half or replay
    logic [TILE_W-1:0] s;
    logic [DEC_LANES-1:0] active;  // lane decodes a valid set in this stripe
    logic [DEC_LANES-1:0][OFS_W-1:0] ofs;
  } stripe_t;

  // what the memory schedule needs of a stripe
  typedef struct packed {
    logic [TILE_W-1:0] s;
    logic [DEC_LANES-1:0] active;
    logic [DEC_LANES-1:0][OFS_W-1:0] ofs;
  } stripe_lanes_t;

  // one code handed from the stripe records to the commit stages
  typedef struct packed {
    logic valid;  // issued
    logic cand;  // succeeded with positions and not vetoed
    logic vetoed;
    logic half;
    ofs_t ofs;
    code_t code;
    logic [1:0] count;
    logic [SC_T-1:0][SC_POS_W-1:0] pos;
    syn_t syn;
  } feed_t;

  // stripe of one lane at a data-plane access
  typedef struct packed {
    logic active;
    slot_t row_slot;  // B(i)
    slot_t col_slot;  // B(i-1)
    logic [TILE_W-1:0] s;
  } lane_access_t;

  // one decode of a stripe at its data-plane write
  typedef struct packed {
    logic commit;
    logic cand;
    logic [SC_T-1:0] live;  // issued, and position i below the count
    logic [SC_T-1:0][SC_POS_W-1:0] pos;  // tile field already turned into the bank
  } flip_code_t;

  // FUNCTIONS

  // Slot of an index at a signed distance (-7 .. 7) from the index in slot `base`.
  function automatic slot_t slot_step(input slot_t base, input int signed step);
    int unsigned s;
    s = int'(base) + step + 2 * WIN_SLOTS;
    for (int k = 0; k < 3; k++) begin
      if (s >= WIN_SLOTS) s -= WIN_SLOTS;
    end
    return slot_t'(s);
  endfunction

  // Last issue cycle of lane stripe q.
  function automatic int unsigned stripe_last(input int unsigned q);
    return 3 * q + 3 + q / 5;
  endfunction

  // alpha^(-e), alpha^(-3e) and alpha^(-5e) as a syndrome-shaped word
  function automatic syn_t h_step(input int unsigned e);
    int unsigned n;
    n = (ORDER11 - (e % ORDER11)) % ORDER11;
    return {gf11_alpha_pow(5 * n), gf11_alpha_pow(3 * n), gf11_alpha_pow(n)};
  endfunction

  typedef syn_t [TILES-1:0] h_stripe_tab_t;
  typedef syn_t [STRIPE_CODES-1:0] h_code_tab_t;

  // sc_h(base + 16 s) for every stripe s
  function automatic h_stripe_tab_t build_h_stripe(input int unsigned base);
    h_stripe_tab_t tab;
    for (int unsigned s = 0; s < TILES; s++) tab[s] = sc_h(base + STRIPE_CODES * s);
    return tab;
  endfunction

  function automatic h_code_tab_t build_h_code();
    h_code_tab_t tab;
    for (int unsigned y = 0; y < STRIPE_CODES; y++) tab[y] = h_step(y);
    return tab;
  endfunction

  localparam h_stripe_tab_t H_ROW_PART = build_h_stripe(
      0
  );  // h(16 s), crossing value of a column flip
  localparam h_stripe_tab_t H_COL_PART = build_h_stripe(COLS);  // h(512 + 16 s)
  localparam h_code_tab_t H_CODE_STEP = build_h_code();

  // Multiply each of S1, S3, S5 of a syndrome-shaped word by the matching part of another.
  function automatic syn_t syn_scale(input syn_t a, input syn_t b);
    syn_t r;
    for (int k = 0; k < 3; k++) begin
      r[M11*k+:M11] = gf11_mul(a[M11*k+:M11], b[M11*k+:M11]);
    end
    return r;
  endfunction

  // Crossing delta value sent by a flip of code r: h(r) for a row-part flip, h(512 + r) otherwise.
  function automatic syn_t cross_value(input code_t r, input logic row_part);
    syn_t base;
    base = row_part ? H_ROW_PART[r[CODE_W-1:Y_W]] : H_COL_PART[r[CODE_W-1:Y_W]];
    return syn_scale(base, H_CODE_STEP[r[Y_W-1:0]]);
  endfunction

endpackage
