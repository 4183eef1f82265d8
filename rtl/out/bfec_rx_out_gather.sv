// Payload extraction from drained row pairs and packing into two-beat buffer words.
module bfec_rx_out_gather
  import bfec_pkg::*;
  import bfec_rx_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // row pairs of accepted frames
    input logic                                     i_valid,
    input logic [         ROW_W-2:0]                i_pair,
    input logic                                     i_eob,
    input logic [ROWS_PER_CYCLE-1:0][INFO_COLS-1:0] i_row,

    // completed word, to be written in the cycle it is presented
    output logic                  o_word_valid,
    output logic [WORD_PTR_W-1:0] o_word_ptr,
    output logic [    WORD_W-1:0] o_word_data,

    // word whose lower beat ends a frame, written as soon as the port allows
    output logic                  o_flush_valid,
    output logic [WORD_PTR_W-1:0] o_flush_ptr,
    output logic [    WORD_W-1:0] o_flush_data,
    input  logic                  i_flush_done
);

  localparam int unsigned MERGE_W = WORD_W + PAIR_BITS;
  localparam int unsigned TOTAL_W = $clog2(MERGE_W);

  // PAYLOAD OF A ROW PAIR
  logic [ PAIR_BITS-1:0] chunk;
  logic [PAIR_CNT_W-1:0] chunk_bits;

  always_comb begin
    if (i_pair == '0) begin
      chunk = PAIR_BITS'({i_row[1], i_row[0][INFO_COLS-1:HDR_BITS]});
      chunk_bits = PAIR_CNT_W'(ROW0_BITS + INFO_COLS);
    end else if (i_pair[$clog2(PAIRS_PER_CW)-1:0] == $clog2(PAIRS_PER_CW)'(PAIRS_PER_CW - 1)) begin
      chunk = PAIR_BITS'({i_row[1][PAR_ROW_BITS-1:0], i_row[0]});
      chunk_bits = PAIR_CNT_W'(INFO_COLS + PAR_ROW_BITS);
    end else begin
      chunk = {i_row[1], i_row[0]};
      chunk_bits = PAIR_CNT_W'(PAIR_BITS);
    end
  end

  // WORD ASSEMBLY
  logic [WORD_W-1:0] acc_r;
  logic [FILL_W-1:0] fill_r;
  logic [WORD_PTR_W-1:0] ptr_r;
  logic flush_r;
  logic word_valid_r;
  logic [WORD_PTR_W-1:0] word_ptr_r;
  logic [WORD_W-1:0] word_data_r;

  logic [MERGE_W-1:0] merged;
  logic [TOTAL_W-1:0] total;
  logic [TOTAL_W-1:0] rest;
  logic [WORD_W-1:0] rest_data;
  logic [WORD_W-1:0] acc_nxt;
  logic [FILL_W-1:0] fill_nxt;
  logic [WORD_PTR_W-1:0] ptr_nxt;
  logic flush_nxt;
  logic word_load;
  logic [WORD_W-1:0] word_data_nxt;

  assign merged = ({{WORD_W{1'b0}}, chunk} << fill_r) | {{PAIR_BITS{1'b0}}, acc_r};
  assign total  = TOTAL_W'(fill_r) + TOTAL_W'(chunk_bits);

  always_comb begin
    acc_nxt = acc_r;
    fill_nxt = fill_r;
    ptr_nxt = ptr_r;
    flush_nxt = flush_r && !i_flush_done;
    word_load = 1'b0;
    word_data_nxt = merged[WORD_W-1:0];
    rest = total;
    rest_data = merged[WORD_W-1:0];

    if (i_valid) begin
      if (total >= TOTAL_W'(WORD_W)) begin
        word_load = 1'b1;
        ptr_nxt = ptr_r + 1'b1;
        rest = total - TOTAL_W'(WORD_W);
        rest_data = WORD_W'(merged[MERGE_W-1:WORD_W]);
      end
      acc_nxt  = rest_data;
      fill_nxt = FILL_W'(rest);

      // frame end: pad the last beat
      if (i_eob) begin
        if (rest > TOTAL_W'(AXIS_W)) begin
          word_load = 1'b1;
          word_data_nxt = rest_data;
          ptr_nxt = ptr_r + 1'b1;
          acc_nxt = '0;
          fill_nxt = '0;
        end else if (rest != '0) begin
          fill_nxt  = FILL_W'(AXIS_W);
          flush_nxt = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      fill_r <= '0;
      ptr_r <= '0;
      flush_r <= 1'b0;
      word_valid_r <= 1'b0;
    end else begin
      acc_r <= acc_nxt;
      fill_r <= fill_nxt;
      ptr_r <= ptr_nxt;
      flush_r <= flush_nxt;
      word_valid_r <= word_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_load) begin
      word_ptr_r  <= ptr_r;
      word_data_r <= word_data_nxt;
    end
  end

  assign o_word_valid  = word_valid_r;
  assign o_word_ptr    = word_ptr_r;
  assign o_word_data   = word_data_r;
  assign o_flush_valid = flush_r;
  assign o_flush_ptr   = ptr_r;
  assign o_flush_data  = acc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frame_start_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_pair == '0 |-> fill_r == '0 || fill_r == FILL_W'(AXIS_W))
  else $error("frame does not start on a beat boundary");
  // A flush waits at most two cycles behind words, and the next frame completes its
  // first word later than that, so a flush never outlives its address.
  a_flush_before_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_load |-> !flush_r || i_flush_done)
  else $error("word completed over a pending flush");
  a_flush_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_done |-> flush_r)
  else $error("flush written without a request");
`endif

endmodule
