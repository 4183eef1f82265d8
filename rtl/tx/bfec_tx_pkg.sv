// Types and constant tables of the transmit path.
package bfec_tx_pkg;

  import bfec_pkg::*;
  import bfec_gf_pkg::*;

  // ROW PAIRS
  localparam int unsigned PAIRS = ROWS / ROWS_PER_CYCLE;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned LAST_BEAT = BEATS_PER_FRAME - 1;
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_FRAME);
  localparam int unsigned PAIRS_PER_CW = OUTER_ROWS / ROWS_PER_CYCLE;

  // Payload bits taken by a row pair: pair 0 carries the header, the last pair of an
  // outer codeword carries its parity.
  localparam int unsigned PAIR_BITS = ROWS_PER_CYCLE * INFO_COLS;
  localparam int unsigned PAIR_BITS_HDR = PAIR_BITS - HDR_BITS;
  localparam int unsigned PAIR_BITS_PAR = PAIR_BITS - OUTER_PAR;
  localparam int unsigned ROW0_PAYLOAD = INFO_COLS - HDR_BITS;

  typedef logic [ROWS_PER_CYCLE-1:0][INFO_COLS-1:0] info_pair_t;
  typedef logic [ROWS_PER_CYCLE-1:0][COLS-1:0] row_pair_t;

  // one row pair on its way down the path
  typedef struct packed {
    logic sos;  // the block opens a stream, its predecessor is all zero
    logic [PAIR_W-1:0] pair;  // rows 2*pair and 2*pair+1
  } pair_tag_t;

  // header fields of a frame, fixed when its first beat is taken
  typedef struct packed {
    logic sos;
    logic [MFC_W-1:0] mfc;
    logic [STATUS_W-1:0] status;
  } frame_hdr_t;

  // OUTER CODE: x^e mod GEN_OUTER
  // A row pair spans degrees 957..0 of its chunk, and the running remainder moves up by
  // x^958 per pair, so exponents up to 958 + 55 are needed.
  localparam int unsigned OUTER_POW_N = PAIR_BITS + OUTER_PAR;

  typedef logic [OUTER_POW_N-1:0][OUTER_PAR-1:0] outer_pow_t;

  function automatic outer_pow_t outer_pow_table();
    outer_pow_t table_out;
    logic [OUTER_PAR-1:0] rem;
    rem = OUTER_PAR'(1);
    for (int e = 0; e < OUTER_POW_N; e++) begin
      table_out[e] = rem;
      rem = rem[OUTER_PAR-1] ? ((rem << 1) ^ GEN_OUTER[OUTER_PAR-1:0]) : (rem << 1);
    end
    return table_out;
  endfunction

  // STAIRCASE CODE: x^e mod GEN_SC
  typedef logic [SC_N-1:0][SC_PAR-1:0] sc_pow_t;

  function automatic sc_pow_t sc_pow_table();
    sc_pow_t table_out;
    logic [SC_PAR-1:0] rem;
    rem = SC_PAR'(1);
    for (int e = 0; e < SC_N; e++) begin
      table_out[e] = rem;
      rem = rem[SC_PAR-1] ? ((rem << 1) ^ GEN_SC[SC_PAR-1:0]) : (rem << 1);
    end
    return table_out;
  endfunction

  // Multiply a remainder by x^-1 mod GEN_SC. The generator has a constant term, so adding it
  // clears bit 0 before the shift.
  function automatic logic [SC_PAR-1:0] sc_div_x(input logic [SC_PAR-1:0] rem);
    return rem[0] ? ((rem >> 1) ^ GEN_SC[SC_PAR:1]) : (rem >> 1);
  endfunction

  // SCRAMBLER
  // Each state bit is held as the mask of seed bits it depends on. PRBS_OUT[n] gives payload
  // bit n of a beat and PRBS_ADV[i] bit i of the state one beat later.
  typedef logic [AXIS_W-1:0][PRBS_W-1:0] prbs_out_t;
  typedef logic [PRBS_W-1:0][PRBS_W-1:0] prbs_adv_t;

  function automatic logic [PRBS_W-1:0][PRBS_W-1:0] prbs_step(
      input logic [PRBS_W-1:0][PRBS_W-1:0] mask);
    return {mask[PRBS_W-2:0], mask[PRBS_W-1] ^ mask[PRBS_TAP-1]};
  endfunction

  function automatic prbs_out_t prbs_out_table();
    prbs_out_t table_out;
    logic [PRBS_W-1:0][PRBS_W-1:0] mask;
    for (int i = 0; i < PRBS_W; i++) mask[i] = PRBS_W'(1) << i;
    for (int n = 0; n < AXIS_W; n++) begin
      table_out[n] = mask[PRBS_W-1];
      mask = prbs_step(mask);
    end
    return table_out;
  endfunction

  function automatic prbs_adv_t prbs_adv_table();
    logic [PRBS_W-1:0][PRBS_W-1:0] mask;
    for (int i = 0; i < PRBS_W; i++) mask[i] = PRBS_W'(1) << i;
    for (int n = 0; n < AXIS_W; n++) mask = prbs_step(mask);
    return mask;
  endfunction

endpackage
