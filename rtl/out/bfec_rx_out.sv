// Receive output stage: payload, outer corrections, descrambler, checks, buffer and AXI4-Stream.
module bfec_rx_out
  import bfec_pkg::*;
  import bfec_rx_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_en,
    input logic i_ram_en, // macro accesses allowed, known from the first clock edge

    // staircase window drain
    input logic   i_drain_valid,
    input drain_t i_drain,

    // outer decoder results
    input logic       i_res_valid,
    input outer_res_t i_res,

    // AXI4-Stream master
    output logic                   o_tvalid,
    input  logic                   i_tready,
    output logic [     AXIS_W-1:0] o_tdata,
    output logic [AXIS_KEEP_W-1:0] o_tkeep,
    output logic                   o_tlast,
    output logic                   o_tuser,

    // events and header
    output logic [CORR_EV_W-1:0] o_ev_outer_corr,
    output logic                 o_ev_frame_out,
    output logic                 o_ev_frame_uncorr,
    output logic                 o_ev_frame_drop,
    output logic                 o_ev_chk_fail,
    output logic                 o_ev_mfc_jump,
    output logic [    MFC_W-1:0] o_hdr_mfc,
    output logic [ STATUS_W-1:0] o_hdr_status
);

  // Everything but the AXI output register is held in reset while the receive path is off.
  logic rx_rst_n;

  assign rx_rst_n = i_rst_n && i_rx_en;

  // FRAME ACCEPTANCE
  // A frame is taken only if all its beats fit beside the beats of earlier frames not
  // yet sent. Otherwise it is dropped whole.
  logic [BUF_CNT_W-1:0] held_r;  // beats of accepted frames not yet sent
  logic sob;
  logic accept;
  logic keep_r;
  logic sent;

  assign sob = i_drain_valid && i_drain.sob;
  assign accept = held_r <= BUF_CNT_W'(FRAME_ROOM);

  always_ff @(posedge i_clk) begin
    if (!rx_rst_n) begin
      held_r <= '0;
      keep_r <= 1'b0;
      o_ev_frame_drop <= 1'b0;
    end else begin
      held_r <= held_r + ((sob && accept) ? BUF_CNT_W'(BEATS_PER_FRAME) : '0) - BUF_CNT_W'(sent);
      if (sob) keep_r <= accept;
      o_ev_frame_drop <= sob && !accept;
    end
  end

  // INPUT REGISTER
  logic s0_valid_r;
  logic s0_keep_r;
  logic s0_sob_r;
  logic s0_eob_r;
  logic s0_skip_r;
  logic [ROW_W-2:0] s0_pair_r;
  logic [ROWS_PER_CYCLE-1:0][INFO_COLS-1:0] s0_row_r;
  logic [ROWS_PER_CYCLE-1:0][SYN_W-1:0] s0_syn_r;

  always_ff @(posedge i_clk) begin
    if (!rx_rst_n) begin
      s0_valid_r <= 1'b0;
      s0_keep_r  <= 1'b0;
      s0_sob_r   <= 1'b0;
    end else begin
      s0_valid_r <= i_drain_valid;
      s0_keep_r  <= sob ? accept : keep_r;
      s0_sob_r   <= sob;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_drain_valid) begin
      s0_eob_r  <= i_drain.eob;
      s0_skip_r <= i_drain.chk_skip;
      s0_pair_r <= i_drain.pair;
      s0_syn_r  <= i_drain.syn;
      for (int j = 0; j < int'(ROWS_PER_CYCLE); j++) s0_row_r[j] <= i_drain.row[j][INFO_COLS-1:0];
    end
  end

  // The staircase parity columns are not payload.
  logic unused_parity;
  assign unused_parity = ^{i_drain.row[0][COLS-1:INFO_COLS], i_drain.row[1][COLS-1:INFO_COLS]};

  // FRAME TABLE
  // Accepted frames in order. The result side fills a frame in, and the read side and
  // the AXI side follow it.
  frame_info_t [FRAME_SLOTS-1:0] info_r;
  logic [SLOT_W-1:0] alloc_slot_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic [SLOT_W-1:0] out_slot_r;
  logic [SLOT_W:0] rd_frames_r;  // accepted frames not yet fully read
  logic info_valid;
  logic [SLOT_W-1:0] info_slot;
  frame_info_t info;
  logic rd_frame_end;
  logic out_frame_end;
  logic alloc;

  assign alloc = s0_sob_r && s0_keep_r;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < int'(FRAME_SLOTS); f++) begin
      if (alloc && alloc_slot_r == SLOT_W'(f)) info_r[f] <= '0;
      else if (info_valid && info_slot == SLOT_W'(f)) info_r[f] <= info;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rx_rst_n) begin
      alloc_slot_r <= '0;
      rd_slot_r <= '0;
      out_slot_r <= '0;
      rd_frames_r <= '0;
    end else begin
      if (alloc) alloc_slot_r <= alloc_slot_r + 1'b1;
      if (rd_frame_end) rd_slot_r <= rd_slot_r + 1'b1;
      if (out_frame_end) out_slot_r <= out_slot_r + 1'b1;
      rd_frames_r <= rd_frames_r + (SLOT_W + 1)'(alloc) - (SLOT_W + 1)'(rd_frame_end);
    end
  end

  // PAYLOAD GATHER
  logic word_valid;
  logic [WORD_PTR_W-1:0] word_ptr;
  logic [WORD_W-1:0] word_data;
  logic flush_valid;
  logic [WORD_PTR_W-1:0] flush_ptr;
  logic [WORD_W-1:0] flush_data;
  logic flush_done;

  bfec_rx_out_gather u_gather (
      .i_clk        (i_clk),
      .i_rst_n      (rx_rst_n),
      .i_valid      (s0_valid_r && s0_keep_r),
      .i_pair       (s0_pair_r),
      .i_eob        (s0_eob_r),
      .i_row        (s0_row_r),
      .o_word_valid (word_valid),
      .o_word_ptr   (word_ptr),
      .o_word_data  (word_data),
      .o_flush_valid(flush_valid),
      .o_flush_ptr  (flush_ptr),
      .o_flush_data (flush_data),
      .i_flush_done (flush_done)
  );

  // BUFFER
  logic beat_valid;
  logic [AXIS_W-1:0] beat_data;
  beat_tag_t beat_tag;
  logic beat_pop;

  bfec_rx_out_buf u_buf (
      .i_clk           (i_clk),
      .i_rst_n         (rx_rst_n),
      .i_ram_en        (i_ram_en),
      .i_word_valid    (word_valid),
      .i_word_ptr      (word_ptr),
      .i_word_data     (word_data),
      .i_flush_valid   (flush_valid),
      .i_flush_ptr     (flush_ptr),
      .i_flush_data    (flush_data),
      .o_flush_done    (flush_done),
      .i_rd_frame_valid(rd_frames_r != '0),
      .i_rd_progress   (info_r[rd_slot_r].progress),
      .i_rd_done       (info_r[rd_slot_r].done),
      .o_rd_frame_end  (rd_frame_end),
      .o_beat_valid    (beat_valid),
      .o_beat_data     (beat_data),
      .o_beat_tag      (beat_tag),
      .i_beat_pop      (beat_pop)
  );

  // RESULTS AND HEADER
  logic prev_valid;
  logic prev_list;
  prev_corr_t prev;
  logic job_valid;
  logic [CW_IDX_W-1:0] job_cw;
  logic job_skip;
  logic job_list;
  own_corr_t [OUTER_T-1:0] job_own;
  logic job_ready;
  logic chk_idle;
  logic set_done;
  logic set_fail;
  logic corr_valid;
  cw_corr_t corr;

  bfec_rx_out_res u_res (
      .i_clk          (i_clk),
      .i_rst_n        (rx_rst_n),
      .i_frame_valid  (s0_sob_r),
      .i_frame_keep   (s0_keep_r),
      .i_frame_skip   (s0_skip_r),
      .i_frame_slot   (alloc_slot_r),
      .i_frame_hdr    (s0_row_r[0][HDR_KEEP-1:0]),
      .i_res_valid    (i_res_valid),
      .i_res          (i_res),
      .o_prev_valid   (prev_valid),
      .o_prev_list    (prev_list),
      .o_prev         (prev),
      .o_job_valid    (job_valid),
      .o_job_cw       (job_cw),
      .o_job_skip     (job_skip),
      .o_job_list     (job_list),
      .o_job_own      (job_own),
      .i_job_ready    (job_ready),
      .i_chk_idle     (chk_idle),
      .i_set_done     (set_done),
      .i_set_fail     (set_fail),
      .o_info_valid   (info_valid),
      .o_info_slot    (info_slot),
      .o_info         (info),
      .o_corr_valid   (corr_valid),
      .o_corr         (corr),
      .o_ev_outer_corr(o_ev_outer_corr),
      .o_ev_mfc_jump  (o_ev_mfc_jump),
      .o_ev_chk_fail  (o_ev_chk_fail),
      .o_hdr_mfc      (o_hdr_mfc),
      .o_hdr_status   (o_hdr_status)
  );

  // CONSISTENCY CHECK
  bfec_rx_out_chk u_chk (
      .i_clk       (i_clk),
      .i_rst_n     (rx_rst_n),
      .i_syn_valid (s0_valid_r),
      .i_syn_pair  (s0_pair_r[$clog2(PAIRS_PER_CW)-1:0]),
      .i_syn       (s0_syn_r),
      .i_prev_valid(prev_valid),
      .i_prev_list (prev_list),
      .i_prev      (prev),
      .i_job_valid (job_valid),
      .i_job_cw    (job_cw),
      .i_job_skip  (job_skip),
      .i_job_list  (job_list),
      .i_job_own   (job_own),
      .o_job_ready (job_ready),
      .o_idle      (chk_idle),
      .o_set_done  (set_done),
      .o_set_fail  (set_fail)
  );

  // AXI OUTPUT
  bfec_rx_out_axi u_axi (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rx_en          (i_rx_en),
      .i_beat_valid     (beat_valid),
      .i_beat_data      (beat_data),
      .i_beat_tag       (beat_tag),
      .o_beat_pop       (beat_pop),
      .i_frame_seed     (info_r[out_slot_r].seed),
      .i_frame_uncorr   (info_r[out_slot_r].uncorr),
      .o_frame_end      (out_frame_end),
      .i_corr_valid     (corr_valid),
      .i_corr           (corr),
      .o_tvalid         (o_tvalid),
      .i_tready         (i_tready),
      .o_tdata          (o_tdata),
      .o_tkeep          (o_tkeep),
      .o_tlast          (o_tlast),
      .o_tuser          (o_tuser),
      .o_sent           (sent),
      .o_ev_frame_out   (o_ev_frame_out),
      .o_ev_frame_uncorr(o_ev_frame_uncorr)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ROW_W-2:0] pair_expect_r;
  logic [ SLOT_W:0] live_frames_r;  // accepted frames whose last beat is not yet taken

  always_ff @(posedge i_clk) begin
    if (!rx_rst_n) begin
      pair_expect_r <= '0;
      live_frames_r <= '0;
    end else begin
      if (i_drain_valid) pair_expect_r <= i_drain.pair + 1'b1;
      live_frames_r <= live_frames_r + (SLOT_W + 1)'(alloc) - (SLOT_W + 1)'(out_frame_end);
    end
  end

  a_drain_order :
  assert property (@(posedge i_clk) disable iff (!rx_rst_n)
    i_drain_valid |-> i_drain.pair == pair_expect_r
      && i_drain.sob == (i_drain.pair == '0) && i_drain.eob == (i_drain.pair == '1))
  else $error("drained row pairs out of order");
  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!rx_rst_n) held_r <= BUF_CNT_W'(BUF_BEATS))
  else $error("more beats held than the buffer has");
  a_slots :
  assert property (@(posedge i_clk) disable iff (!rx_rst_n)
    alloc |-> live_frames_r < (SLOT_W + 1)'(FRAME_SLOTS))
  else $error("frame table overflow");
  a_read_has_frame :
  assert property (@(posedge i_clk) disable iff (!rx_rst_n) rd_frame_end |-> rd_frames_r != '0)
  else $error("read past the accepted frames");
  a_no_x_drain :
  assert property (@(posedge i_clk) disable iff (!rx_rst_n) !$isunknown(
      {i_drain_valid, i_res_valid}
  ))
  else $error("unknown drain or result valid");
`endif

endmodule
