// Outer BCH parity of each 32-row codeword, computed one row pair a cycle.
module bfec_tx_outer
  import bfec_pkg::*;
  import bfec_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_valid,
    input pair_tag_t  i_tag,
    input info_pair_t i_info,

    output logic       o_valid,
    output pair_tag_t  o_tag,
    output info_pair_t o_info
);

  localparam outer_pow_t POW = outer_pow_table();
  localparam int unsigned CW_PAIR_W = $clog2(PAIRS_PER_CW);

  // CHUNK REMAINDER
  // Bit c of row k of the pair is the coefficient of x^(957 - 479k - c) in the pair's chunk,
  // so the chunk reduces by a constant XOR network. Each row keeps its own partial sum until
  // the next stage.
  logic [ROWS_PER_CYCLE-1:0][OUTER_PAR-1:0] chunk_rem;

  always_comb begin
    chunk_rem = '0;
    for (int k = 0; k < ROWS_PER_CYCLE; k++) begin
      for (int c = 0; c < INFO_COLS; c++) begin
        if (i_info[k][c]) chunk_rem[k] ^= POW[PAIR_BITS-1-INFO_COLS*k-c];
      end
    end
  end

  logic                                           chunk_valid_r;
  pair_tag_t                                      chunk_tag_r;
  info_pair_t                                     chunk_info_r;
  logic       [ROWS_PER_CYCLE-1:0][OUTER_PAR-1:0] chunk_rem_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chunk_valid_r <= 1'b0;
    else chunk_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      chunk_tag_r  <= i_tag;
      chunk_info_r <= i_info;
      chunk_rem_r  <= chunk_rem;
    end
  end

  // RUNNING REMAINDER
  // The remainder advances by whole pairs (rem * x^958 + chunk). The parity columns of the
  // last pair are still zero, so after it the remainder is the codeword parity itself.
  logic                       cw_first;
  logic                       cw_last;
  logic       [OUTER_PAR-1:0] rem_r;
  logic       [OUTER_PAR-1:0] rem_shift;
  logic       [OUTER_PAR-1:0] rem_nxt;
  info_pair_t                 info_out;

  assign cw_first = chunk_tag_r.pair[CW_PAIR_W-1:0] == '0;
  assign cw_last  = chunk_tag_r.pair[CW_PAIR_W-1:0] == '1;

  always_comb begin
    rem_shift = '0;
    for (int d = 0; d < OUTER_PAR; d++) begin
      if (rem_r[d]) rem_shift ^= POW[PAIR_BITS+d];
    end
  end

  always_comb begin
    rem_nxt = cw_first ? '0 : rem_shift;
    for (int k = 0; k < ROWS_PER_CYCLE; k++) rem_nxt ^= chunk_rem_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (chunk_valid_r) rem_r <= rem_nxt;
  end

  // PARITY INSERTION
  // Column 478 - d of the last row holds the coefficient of x^d.
  always_comb begin
    info_out = chunk_info_r;
    if (cw_last) begin
      for (int d = 0; d < OUTER_PAR; d++) info_out[1][INFO_COLS-1-d] = rem_nxt[d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= chunk_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (chunk_valid_r) begin
      o_tag  <= chunk_tag_r;
      o_info <= info_out;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_parity_hole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_tag.pair[CW_PAIR_W-1:0] == '1 |-> i_info[1][INFO_COLS-1:OUTER_PAR_COL] == '0)
  else $error("outer parity columns not empty");
`endif

endmodule
