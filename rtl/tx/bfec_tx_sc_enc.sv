// Staircase row parity from the column accumulators of the previous block.
module bfec_tx_sc_enc
  import bfec_pkg::*;
  import bfec_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_valid,
    input pair_tag_t  i_tag,
    input info_pair_t i_info,

    output logic                   o_valid,
    output logic      [PAIR_W-1:0] o_pair,
    output row_pair_t              o_rows
);

  localparam sc_pow_t POW = sc_pow_table();
  localparam int unsigned BANKS_ACC = 2;

  // Position p of a component code is the coefficient of x^(1023-p): column c of this block
  // is position 512 + c, row r of the previous block is position r.
  localparam int unsigned ROW_POS = SC_N - COLS;

  typedef logic [SC_PAR-1:0] rem_t;

  // ROW POSITION VALUES
  // Row pair 0 loads x^1023 and x^1022, later pairs step down by x^-2, so the stepped
  // registers need no reset.
  logic                      first;
  rem_t [ROWS_PER_CYCLE-1:0] h_r;
  rem_t [ROWS_PER_CYCLE-1:0] h_use;

  assign first = i_tag.pair == '0;

  always_comb begin
    for (int k = 0; k < ROWS_PER_CYCLE; k++) h_use[k] = first ? POW[SC_N-1-k] : h_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int k = 0; k < ROWS_PER_CYCLE; k++) h_r[k] <= sc_div_x(sc_div_x(h_use[k]));
    end
  end

  // BANK SELECT
  // Each block fills one bank while the bank of the previous block is read.
  logic bank_r;
  logic bank_use;

  assign bank_use = first ? !bank_r : bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bank_r <= 1'b0;
    else if (i_valid) bank_r <= bank_use;
  end

  // ROW PART OF EACH ROW CODE
  // Two partial sums over the halves of the row, added in the next stage to keep the XOR
  // trees of this stage one level shorter.
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_COLS = (INFO_COLS + 1) / HALVES;

  rem_t [ROWS_PER_CYCLE-1:0][HALVES-1:0] row_rem;

  always_comb begin
    for (int k = 0; k < ROWS_PER_CYCLE; k++) begin
      row_rem[k] = '0;
      for (int c = 0; c < INFO_COLS; c++) begin
        if (i_info[k][c]) row_rem[k][c/HALF_COLS] ^= POW[SC_N-1-ROW_POS-c];
      end
    end
  end

  // COLUMN ACCUMULATORS
  // Information columns are added as the pair enters and parity columns one cycle later,
  // when they exist. Row pair 0 of the next block reads only columns 0 and 1, which are
  // complete by then, and the parity columns of a bank are read 239 pairs later.
  rem_t [     BANKS_ACC-1:0][COLS-1:0] acc_r;  // flops
  rem_t [ROWS_PER_CYCLE-1:0]           col_rem;
  rem_t                                info_delta      [INFO_COLS];
  rem_t                                par_delta       [   SC_PAR];

  always_comb begin
    for (int k = 0; k < ROWS_PER_CYCLE; k++) begin
      col_rem[k] = i_tag.sos ? '0 : acc_r[!bank_use][ROWS_PER_CYCLE*i_tag.pair+k];
    end
  end

  always_comb begin
    for (int c = 0; c < INFO_COLS; c++) begin
      info_delta[c] = '0;
      for (int k = 0; k < ROWS_PER_CYCLE; k++) begin
        if (i_info[k][c]) info_delta[c] ^= h_use[k];
      end
    end
  end

  // STAGE 1
  logic                                        s1_valid_r;
  pair_tag_t                                   s1_tag_r;
  info_pair_t                                  s1_info_r;
  rem_t       [ROWS_PER_CYCLE-1:0][HALVES-1:0] s1_row_rem_r;
  rem_t       [ROWS_PER_CYCLE-1:0]             s1_col_rem_r;
  rem_t       [ROWS_PER_CYCLE-1:0]             s1_h_r;
  logic                                        s1_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_tag_r  <= i_tag;
      s1_info_r <= i_info;
      s1_h_r    <= h_use;
      s1_bank_r <= bank_use;
      s1_row_rem_r <= row_rem;
      s1_col_rem_r <= col_rem;
    end
  end

  // STAGE 2: PARITY COLUMNS
  // Column 511 - d holds the coefficient of x^d.
  rem_t [ROWS_PER_CYCLE-1:0] parity;
  logic                      s1_first;

  always_comb begin
    for (int k = 0; k < ROWS_PER_CYCLE; k++) begin
      parity[k] = s1_col_rem_r[k];
      for (int half = 0; half < HALVES; half++) parity[k] ^= s1_row_rem_r[k][half];
    end
  end

  assign s1_first = s1_tag_r.pair == '0;

  always_comb begin
    for (int k = 0; k < ROWS_PER_CYCLE; k++) begin
      o_rows[k][INFO_COLS-1:0] = s1_info_r[k];
      for (int d = 0; d < SC_PAR; d++) o_rows[k][COLS-1-d] = parity[k][d];
    end
  end

  always_comb begin
    for (int j = 0; j < SC_PAR; j++) begin
      par_delta[j] = '0;
      for (int k = 0; k < ROWS_PER_CYCLE; k++) begin
        if (o_rows[k][INFO_COLS+j]) par_delta[j] ^= s1_h_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS_ACC; b++) begin
      if (i_valid && bank_use == 1'(b)) begin
        for (int c = 0; c < INFO_COLS; c++)
        acc_r[b][c] <= (first ? '0 : acc_r[b][c]) ^ info_delta[c];
      end
      if (s1_valid_r && s1_bank_r == 1'(b)) begin
        for (int j = 0; j < SC_PAR; j++) begin
          acc_r[b][INFO_COLS+j] <= (s1_first ? '0 : acc_r[b][INFO_COLS+j]) ^ par_delta[j];
        end
      end
    end
  end

  assign o_valid = s1_valid_r;
  assign o_pair  = s1_tag_r.pair;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PAIR_W-1:0] next_pair_r;
  logic              in_block_r;
  logic              opened_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_pair_r <= '0;
      in_block_r  <= 1'b0;
      opened_r    <= 1'b0;
    end else if (i_valid) begin
      next_pair_r <= i_tag.pair + 1'b1;
      in_block_r  <= i_tag.pair != PAIR_W'(PAIRS - 1);
      opened_r    <= 1'b1;
    end
  end

  a_pairs_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_tag.pair == (in_block_r ? next_pair_r : '0))
  else $error("row pairs out of order");

  a_sos_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !first |-> i_tag.sos == s1_tag_r.sos)
  else $error("stream-start flag changed inside a block");

  a_stream_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !opened_r |-> i_tag.sos)
  else $error("first block after reset does not open a stream");
`endif

endmodule
