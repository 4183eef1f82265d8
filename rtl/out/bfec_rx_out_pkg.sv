// Sizes, constant tables and internal types of the receive output stage.
package bfec_rx_out_pkg;

  import bfec_pkg::*;
  import bfec_gf_pkg::*;

  // OUTPUT BUFFER
  localparam int unsigned BUF_BEATS = 512;
  localparam int unsigned BUF_WORDS = BUF_BEATS / 2;  // a word holds two beats
  localparam int unsigned WORD_W = 2 * AXIS_W;
  localparam int unsigned RAM_W = 256;
  localparam int unsigned RAMS = WORD_W / RAM_W;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_WORDS);
  localparam int unsigned BUF_PTR_W = $clog2(BUF_BEATS) + 1;  // beat position with wrap bit
  localparam int unsigned BUF_CNT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned WORD_PTR_W = BUF_ADDR_W + 1;  // word address with wrap bit
  localparam int unsigned FILL_W = $clog2(WORD_W);
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS_PER_FRAME);
  localparam int unsigned BIT_IDX_W = $clog2(AXIS_W);
  localparam int unsigned PREFETCH_BEATS = 6;
  localparam int unsigned FRAME_ROOM = BUF_BEATS - BEATS_PER_FRAME;  // most beats held at a frame start
  localparam int unsigned LAST_KEEP_BYTES = LAST_BEAT_BITS / 8;

  // PAYLOAD EXTRACTION
  localparam int unsigned CW_PAYLOAD = OUTER_N - OUTER_PAR;  // information bits ahead of the parity
  localparam int unsigned PAIR_BITS = 2 * INFO_COLS;
  localparam int unsigned PAIR_CNT_W = $clog2(PAIR_BITS + 1);
  localparam int unsigned PAYLOAD_IDX_W = $clog2(PAYLOAD_BITS);
  localparam int unsigned ROW0_BITS = INFO_COLS - HDR_BITS;
  localparam int unsigned PAR_ROW_BITS = OUTER_PAR_COL;
  localparam int unsigned HDR_KEEP = HDR_STATUS_LSB + STATUS_W;  // header bits the receiver reads
  localparam int unsigned PAIRS_PER_CW = OUTER_ROWS / ROWS_PER_CYCLE;

  // RESULTS AND CONSISTENCY CHECK
  localparam int unsigned CW_IDX_W = $clog2(OUTER_CW);
  localparam int unsigned CW_ROW_W = $clog2(OUTER_ROWS);
  localparam int unsigned INFO_COL_W = $clog2(INFO_COLS);
  localparam int unsigned CORR_IDX_W = $clog2(OUTER_T);
  localparam int unsigned PREV_ENTRIES = OUTER_CW * OUTER_T;  // corrections of one block
  localparam int unsigned PREV_IDX_W = $clog2(PREV_ENTRIES);
  localparam int unsigned CHK_GROUPS = 8;  // codewords of syndromes waiting for their result
  localparam int unsigned CHK_GROUP_W = $clog2(CHK_GROUPS);
  localparam int unsigned CHK_LANES = 4;  // row codes tested per cycle
  localparam int unsigned CHK_STEPS = OUTER_ROWS / CHK_LANES;
  localparam int unsigned CHK_STEP_W = $clog2(CHK_STEPS);
  localparam int unsigned FRAME_SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(FRAME_SLOTS);
  localparam int unsigned CORR_DEPTH = 40;
  localparam int unsigned RES_DEPTH = 4;
  localparam int unsigned CORR_EV_W = $clog2(OUTER_CW * OUTER_T + 1);

  // bit i of a codeword sits in row i / 479: i * 17513 >> 23 is exact for i < 15328
  localparam int unsigned DIV_COLS_MUL = 17513;
  localparam int unsigned DIV_COLS_SHIFT = 23;

  // TYPES

  // outer correction placed in the payload stream
  typedef struct packed {
    logic valid;
    logic [BEAT_IDX_W-1:0] beat;
    logic [BIT_IDX_W-1:0] bit_idx;
  } pay_corr_t;

  // payload corrections of one codeword
  typedef struct packed {
    logic [CW_IDX_W-1:0] cw;
    pay_corr_t [OUTER_T-1:0] corr;
  } cw_corr_t;

  // contribution of a correction to a row code of its own block
  typedef struct packed {
    logic valid;
    logic [CW_ROW_W-1:0] row;  // row within the codeword
    syn_t h;
  } own_corr_t;

  // contribution of a correction to a row code of the next block (code = its column)
  typedef struct packed {
    logic [CW_IDX_W-1:0] group;  // column / 32
    logic [CW_ROW_W-1:0] code;  // column % 32
    syn_t h;
  } prev_corr_t;

  // state of an accepted frame, shared by the result side, the reader and the AXI side
  typedef struct packed {
    logic [PRBS_W-1:0] seed;
    logic [CW_IDX_W:0] progress;  // codeword results taken, 0..16
    logic done;  // check finished, uncorr final
    logic uncorr;
  } frame_info_t;

  // beat leaving the buffer
  typedef struct packed {
    logic [BEAT_IDX_W-1:0] idx;
    logic last;
  } beat_tag_t;

  // CONSTANT TABLES

  typedef logic [2**BEAT_IDX_W-1:0][CW_IDX_W-1:0] beat_cw_table_t;  // padded to a power of two
  typedef logic [OUTER_CW-1:0][BEAT_IDX_W-1:0] cw_beat_table_t;
  typedef logic [OUTER_CW-1:0][PAYLOAD_IDX_W-1:0] cw_start_table_t;
  typedef logic [AXIS_W-1:0][PRBS_W-1:0] prbs_out_map_t;
  typedef logic [PRBS_W-1:0][PRBS_W-1:0] prbs_step_map_t;
  typedef logic [2:0][31:0][M11-1:0] gf_pow_table_t;

  // Codeword holding the last payload bit of each beat.
  function automatic beat_cw_table_t beat_last_cw_table();
    beat_cw_table_t table_out;
    table_out = '1;
    for (int k = 0; k < int'(BEATS_PER_FRAME); k++) begin
      int last_bit;
      last_bit = (k == int'(BEATS_PER_FRAME) - 1) ? int'(PAYLOAD_BITS) - 1 : int'(AXIS_W) * k + int'(AXIS_W) - 1;
      table_out[k] = CW_IDX_W'((last_bit + int'(HDR_BITS)) / int'(CW_PAYLOAD));
    end
    return table_out;
  endfunction

  // Beat holding the last payload bit of each codeword.
  function automatic cw_beat_table_t cw_last_beat_table();
    cw_beat_table_t table_out;
    for (int m = 0; m < int'(OUTER_CW); m++) begin
      table_out[m] = BEAT_IDX_W'((int'(CW_PAYLOAD) * (m + 1) - int'(HDR_BITS) - 1) / int'(AXIS_W));
    end
    return table_out;
  endfunction

  // Payload index of codeword bit 0, plus the header length.
  function automatic cw_start_table_t cw_start_table();
    cw_start_table_t table_out;
    for (int m = 0; m < int'(OUTER_CW); m++) table_out[m] = PAYLOAD_IDX_W'(int'(CW_PAYLOAD) * m);
    return table_out;
  endfunction

  // Beat bit j of the scrambler as a mask over the state at the beat's first bit.
  function automatic prbs_out_map_t prbs_out_map();
    prbs_step_map_t state;
    prbs_out_map_t  map;
    for (int i = 0; i < int'(PRBS_W); i++) state[i] = PRBS_W'(1) << i;
    for (int j = 0; j < int'(AXIS_W); j++) begin
      map[j] = state[PRBS_W-1];
      state  = {state[PRBS_W-2:0], state[PRBS_W-1] ^ state[PRBS_TAP-1]};
    end
    return map;
  endfunction

  // Scrambler state one beat later, as masks over the present state.
  function automatic prbs_step_map_t prbs_step_map();
    prbs_step_map_t state;
    for (int i = 0; i < int'(PRBS_W); i++) state[i] = PRBS_W'(1) << i;
    for (int j = 0; j < int'(AXIS_W); j++)
    state = {state[PRBS_W-2:0], state[PRBS_W-1] ^ state[PRBS_TAP-1]};
    return state;
  endfunction

  // alpha^(j * scale * x) for j = 1, 3, 5 and x = 0..31
  function automatic gf_pow_table_t gf_pow_table(input int unsigned scale);
    gf_pow_table_t table_out;
    for (int jj = 0; jj < 3; jj++) begin
      for (int x = 0; x < 32; x++) begin
        table_out[jj][x] = gf11_alpha_pow((2 * jj + 1) * scale * x);
      end
    end
    return table_out;
  endfunction

  localparam beat_cw_table_t BEAT_LAST_CW = beat_last_cw_table();
  localparam cw_beat_table_t CW_LAST_BEAT = cw_last_beat_table();
  localparam cw_start_table_t CW_START = cw_start_table();
  localparam prbs_out_map_t PRBS_OUT = prbs_out_map();
  localparam prbs_step_map_t PRBS_STEP = prbs_step_map();
  localparam gf_pow_table_t SC_POW_LO = gf_pow_table(1);
  localparam gf_pow_table_t SC_POW_HI = gf_pow_table(32);

  // Syndrome column {S5, S3, S1} of the component-code position with exponent e = 1023 - p.
  function automatic syn_t sc_column(input logic [SC_POS_W-1:0] e);
    syn_t h;
    for (int jj = 0; jj < 3; jj++) begin
      h[jj*M11+:M11] = gf11_mul(SC_POW_LO[jj][e[4:0]], SC_POW_HI[jj][e[9:5]]);
    end
    return h;
  endfunction

  // Scrambler output for one beat.
  function automatic logic [AXIS_W-1:0] prbs_beat(input logic [PRBS_W-1:0] state);
    logic [AXIS_W-1:0] bits;
    for (int j = 0; j < int'(AXIS_W); j++) bits[j] = ^(PRBS_OUT[j] & state);
    return bits;
  endfunction

  function automatic logic [PRBS_W-1:0] prbs_next(input logic [PRBS_W-1:0] state);
    logic [PRBS_W-1:0] next;
    for (int i = 0; i < int'(PRBS_W); i++) next[i] = ^(PRBS_STEP[i] & state);
    return next;
  endfunction

endpackage
