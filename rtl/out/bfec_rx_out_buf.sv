// Output buffer of 256 two-beat words in one-port macros, with the read side and its prefetch.
module bfec_rx_out_buf
  import bfec_pkg::*;
  import bfec_rx_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ram_en, // known from the first clock edge

    // writes from the gather
    input  logic                  i_word_valid,
    input  logic [WORD_PTR_W-1:0] i_word_ptr,
    input  logic [    WORD_W-1:0] i_word_data,
    input  logic                  i_flush_valid,
    input  logic [WORD_PTR_W-1:0] i_flush_ptr,
    input  logic [    WORD_W-1:0] i_flush_data,
    output logic                  o_flush_done,

    // frame at the read side
    input  logic                i_rd_frame_valid,
    input  logic [CW_IDX_W : 0] i_rd_progress,
    input  logic                i_rd_done,
    output logic                o_rd_frame_end,

    // prefetched beats, in order
    output logic                   o_beat_valid,
    output logic      [AXIS_W-1:0] o_beat_data,
    output beat_tag_t              o_beat_tag,
    input  logic                   i_beat_pop
);

  localparam int unsigned PREFETCH_PTR_W = $clog2(PREFETCH_BEATS);
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_BEATS + 1);
  localparam logic [BEAT_IDX_W-1:0] LAST_IDX = BEAT_IDX_W'(BEATS_PER_FRAME - 1);

  // PORT ARBITRATION
  // The gather cannot wait, so its words go first, then a pending flush, then reads.
  logic wr_word;
  logic wr_flush;
  logic rd_go;
  logic ram_ce;
  logic ram_we;
  logic [BUF_ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;
  logic [BUF_PTR_W-1:0] rd_pos_r;

  assign wr_word = i_word_valid;
  assign wr_flush = i_flush_valid && !i_word_valid;
  // No access while in reset, so the macros never see unknown controls. The reset arrives
  // registered and is unknown at the first edge after power-up, so the enable from the reset
  // port is needed as well.
  assign ram_ce = i_ram_en && i_rst_n && (wr_word || wr_flush || rd_go);
  assign ram_we = wr_word || wr_flush;
  assign ram_wdata = wr_word ? i_word_data : i_flush_data;
  assign o_flush_done = wr_flush;

  always_comb begin
    if (wr_word) ram_addr = i_word_ptr[BUF_ADDR_W-1:0];
    else if (wr_flush) ram_addr = i_flush_ptr[BUF_ADDR_W-1:0];
    else ram_addr = rd_pos_r[BUF_PTR_W-2:1];
  end

  // MACROS
  for (genvar j = 0; j < RAMS; j++) begin : g_ram
    bfec_ram_sp #(
        .DEPTH(BUF_WORDS),
        .WIDTH(RAM_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ram_ce),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata[j*RAM_W+:RAM_W]),
        .o_rdata(ram_rdata[j*RAM_W+:RAM_W])
    );
  end

  // WRITE PROGRESS
  logic [BUF_PTR_W-1:0] wr_done_r;  // beats before this position are in the macros

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_done_r <= '0;
    else if (wr_word) wr_done_r <= {i_word_ptr + 1'b1, 1'b0};
    else if (wr_flush) wr_done_r <= {i_flush_ptr, 1'b1};
  end

  // READ ISSUE
  // A read takes both beats of a word unless the first is odd or ends its frame, so a
  // codeword boundary never costs a second access to the same word.
  logic [BEAT_IDX_W-1:0] rd_idx_r;
  logic [BUF_PTR_W-1:0] avail;
  logic pair_read;
  logic [BEAT_IDX_W-1:0] gate_idx;
  logic gate_ok;
  logic [1:0] rd_need;
  logic [PREFETCH_CNT_W-1:0] prefetch_count_r;
  logic [1:0] flight_beats_r;
  logic [PREFETCH_CNT_W:0] prefetch_demand;

  assign avail = wr_done_r - rd_pos_r;
  assign pair_read = !rd_pos_r[0] && rd_idx_r != LAST_IDX;
  assign gate_idx = pair_read ? rd_idx_r + 1'b1 : rd_idx_r;
  assign rd_need = pair_read ? 2'd2 : 2'd1;
  assign gate_ok = i_rd_frame_valid && i_rd_progress > {1'b0, BEAT_LAST_CW[gate_idx]}
      && (gate_idx != LAST_IDX || i_rd_done);
  assign prefetch_demand = {1'b0, prefetch_count_r} + (PREFETCH_CNT_W + 1)'(flight_beats_r) + (PREFETCH_CNT_W + 1)'(rd_need);
  assign rd_go = !ram_we && gate_ok && avail >= BUF_PTR_W'(rd_need)
      && prefetch_demand <= (PREFETCH_CNT_W + 1)'(PREFETCH_BEATS);
  assign o_rd_frame_end = rd_go && gate_idx == LAST_IDX;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pos_r <= '0;
      rd_idx_r <= '0;
    end else if (rd_go) begin
      rd_pos_r <= rd_pos_r + BUF_PTR_W'(rd_need);
      rd_idx_r <= (gate_idx == LAST_IDX) ? '0 : gate_idx + 1'b1;
    end
  end

  // READ RETURN
  logic flight_odd_r;  // first beat is the upper half of the word
  beat_tag_t [1:0] flight_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flight_beats_r <= '0;
    else flight_beats_r <= rd_go ? rd_need : 2'd0;
  end

  always_ff @(posedge i_clk) begin
    if (rd_go) begin
      flight_odd_r <= rd_pos_r[0];
      flight_tag_r[0] <= '{idx: rd_idx_r, last: rd_idx_r == LAST_IDX};
      flight_tag_r[1] <= '{idx: gate_idx, last: gate_idx == LAST_IDX};
    end
  end

  // PREFETCH QUEUE
  logic [PREFETCH_BEATS-1:0][AXIS_W-1:0] prefetch_data_r;  // registers, not a memory
  beat_tag_t [PREFETCH_BEATS-1:0] prefetch_tag_r;
  logic [PREFETCH_PTR_W-1:0] prefetch_head_r;
  logic [PREFETCH_PTR_W-1:0] prefetch_tail_r;
  logic [PREFETCH_PTR_W-1:0] prefetch_tail_next;
  logic [1:0][AXIS_W-1:0] ret_beat;
  logic pop;

  function automatic logic [PREFETCH_PTR_W-1:0] prefetch_inc(input logic [PREFETCH_PTR_W-1:0] ptr);
    return (ptr == PREFETCH_PTR_W'(PREFETCH_BEATS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign ret_beat[0] = flight_odd_r ? ram_rdata[WORD_W-1:AXIS_W] : ram_rdata[AXIS_W-1:0];
  assign ret_beat[1] = ram_rdata[WORD_W-1:AXIS_W];
  assign prefetch_tail_next = prefetch_inc(prefetch_tail_r);
  assign pop = i_beat_pop && prefetch_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (flight_beats_r != '0) begin
      prefetch_data_r[prefetch_tail_r] <= ret_beat[0];
      prefetch_tag_r[prefetch_tail_r]  <= flight_tag_r[0];
    end
    if (flight_beats_r == 2'd2) begin
      prefetch_data_r[prefetch_tail_next] <= ret_beat[1];
      prefetch_tag_r[prefetch_tail_next]  <= flight_tag_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefetch_head_r  <= '0;
      prefetch_tail_r  <= '0;
      prefetch_count_r <= '0;
    end else begin
      if (flight_beats_r == 2'd1) prefetch_tail_r <= prefetch_tail_next;
      else if (flight_beats_r == 2'd2) prefetch_tail_r <= prefetch_inc(prefetch_tail_next);
      if (pop) prefetch_head_r <= prefetch_inc(prefetch_head_r);
      prefetch_count_r <= prefetch_count_r + PREFETCH_CNT_W'(flight_beats_r) - PREFETCH_CNT_W'(pop);
    end
  end

  always_comb begin
    o_beat_data = prefetch_data_r[0];
    o_beat_tag  = prefetch_tag_r[0];
    for (int i = 1; i < int'(PREFETCH_BEATS); i++) begin
      if (prefetch_head_r == PREFETCH_PTR_W'(i)) begin
        o_beat_data = prefetch_data_r[i];
        o_beat_tag  = prefetch_tag_r[i];
      end
    end
  end

  assign o_beat_valid = prefetch_count_r != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail <= BUF_PTR_W'(BUF_BEATS))
  else $error("read position passed the written beats");
  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_go |-> avail >= BUF_PTR_W'(rd_need))
  else $error("read of a beat not yet written");
  a_prefetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prefetch_count_r <= PREFETCH_CNT_W'(PREFETCH_BEATS))
  else $error("prefetch queue overflow");
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_pop |-> o_beat_valid)
  else $error("pop of an empty prefetch queue");
  a_word_over_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_word |-> {i_word_ptr + 1'b1, 1'b0} - rd_pos_r <= BUF_PTR_W'(BUF_BEATS))
  else $error("word write over beats not yet read");
  a_flush_over_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_flush |-> {i_flush_ptr, 1'b1} - rd_pos_r <= BUF_PTR_W'(BUF_BEATS))
  else $error("flush write over beats not yet read");
`endif

endmodule
