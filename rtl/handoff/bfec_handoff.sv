// Soft-to-hard handoff: hard and reliability bits, burst rule, syndromes and tile writes.
module bfec_handoff
  import bfec_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input rx_cfg_t i_cfg,

    // inner decoder words
    input logic                         i_valid,
    input word_tag_t                    i_tag,
    input logic                         i_eos,
    input ldpc_cw_t  [CW_PER_CYCLE-1:0] i_cw,

    // inner decoder input, for the burst rule
    input logic             i_llr_valid,
    input llr_t [LANES-1:0] i_llr,

    // staircase window
    output logic      [              BLK_START_COPIES-1:0] o_blk_start,
    output blk_info_t                                      o_blk_info,
    output logic      [               BLK_DONE_COPIES-1:0] o_blk_done,
    output logic                                           o_eos,
    output logic                                           o_tile_valid,
    output tile_wr_t                                       o_tile,
    output logic      [                ROWS_PER_CYCLE-1:0] o_rsyn_valid,
    output row_syn_t  [                ROWS_PER_CYCLE-1:0] o_rsyn,
    output logic                                           o_csyn_valid,
    output col_syn_t                                       o_csyn,
    output logic      [$clog2(CW_PER_CYCLE*INNER_K+1)-1:0] o_ev_inner_corr
);

  localparam int unsigned XFER_GROUPS = COLS / BANKS;
  localparam int unsigned EOS_DELAY = 3 + XFER_GROUPS;  // past the last column group
  localparam int unsigned MAG_W = POST_W - 1;
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_CYCLES - 1);

  typedef logic [CW_PER_CYCLE-1:0][INNER_K-1:0] word_bits_t;
  typedef logic [ROWS_PER_CYCLE-1:0][COLS-1:0] row_pair_t;

  // CONFIGURATION COPY
  // Loaded every cycle, reset included, so it is valid on the first word after reset.
  logic [REL_THRESH_W-1:0] thresh_pos_r;
  logic [REL_THRESH_W-1:0] thresh_neg_r;  // level for negative posteriors, threshold minus one
  logic                    thresh_zero_r;
  logic [     UNSAT_W-1:0] n_burst_r;

  logic                    unused_cfg;  // the framer fields and rx_en act elsewhere

  assign unused_cfg = ^{i_cfg.rx_en, i_cfg.fr_thresh, i_cfg.n_lock, i_cfg.n_loss};

  always_ff @(posedge i_clk) begin
    thresh_pos_r  <= i_cfg.rel_thresh;
    thresh_neg_r  <= i_cfg.rel_thresh - 1'b1;
    thresh_zero_r <= i_cfg.rel_thresh == '0;
    n_burst_r     <= i_cfg.n_burst;
  end

  // BURST RUNS
  logic [CW_PER_CYCLE-1:0] mark_in;
  logic                    join_in;
  logic                    starts_in;
  logic                    ends_in;

  bfec_handoff_burst u_burst (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_n_burst  (n_burst_r),
      .i_llr_valid(i_llr_valid),
      .i_llr      (i_llr),
      .i_pop      (i_valid),
      .o_mark     (mark_in),
      .o_join     (join_in),
      .o_starts   (starts_in),
      .o_ends     (ends_in)
  );

  // ARRIVING WORD
  word_bits_t                    hard_in;
  word_bits_t                    relmag_in;
  logic       [CW_PER_CYCLE-1:0] own_in;  // channel count of at least UNSAT_HEAVY
  logic                          stream_first_in;

  // A negative posterior P has |P| >= T exactly when ~P[6:0] >= T - 1, which spares a negation.
  always_comb begin
    for (int w = 0; w < CW_PER_CYCLE; w++) begin
      for (int k = 0; k < INNER_K; k++) begin
        logic             negative;
        logic [MAG_W-1:0] magnitude;
        negative = i_cw[w].post[k][POST_W-1];
        magnitude = i_cw[w].post[k][MAG_W-1:0] ^ {MAG_W{negative}};
        hard_in[w][k] = negative;
        relmag_in[w][k] = thresh_zero_r || (magnitude >= (negative ? thresh_neg_r : thresh_pos_r));
      end
      own_in[w] = i_cw[w].unsat >= UNSAT_W'(UNSAT_HEAVY);
    end
  end

  assign stream_first_in = i_tag.sof && i_tag.sos;

  // HELD WORD
  // A word waits here for the first codeword of the next one, or for the end of the stream.
  logic                          held_r;
  word_tag_t                     held_tag_r;
  logic       [CW_PER_CYCLE-1:0] held_own_r;
  logic                          left_own_r;  // heavy flag of the codeword before the held word
  logic       [CW_PER_CYCLE-1:0] held_mark_r;
  logic                          held_left_r;  // codeword 0 joins the run before it
  logic                          held_ends_r;
  word_bits_t                    held_hard_r;
  word_bits_t                    held_relmag_r;
  logic                          release_word;

  assign release_word = held_r && (i_valid || i_eos);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= 1'b0;
      held_tag_r  <= '0;
      held_own_r  <= '0;
      left_own_r  <= 1'b0;
      held_mark_r <= '0;
      held_left_r <= 1'b0;
      held_ends_r <= 1'b0;
    end else if (i_valid) begin
      held_r      <= 1'b1;
      held_tag_r  <= i_tag;
      held_own_r  <= own_in;
      left_own_r  <= held_own_r[CW_PER_CYCLE-1] && !stream_first_in;
      held_mark_r <= mark_in;
      held_left_r <= stream_first_in ? starts_in : join_in;
      held_ends_r <= ends_in;
    end else if (i_eos) begin
      held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      held_hard_r   <= hard_in;
      held_relmag_r <= relmag_in;
    end
  end

  // BURST FLAGS
  logic [CW_PER_CYCLE+1:0] own_line;  // heavy flags of the held codewords and their neighbours
  logic [CW_PER_CYCLE-1:0] burst;

  assign own_line = {i_valid && own_in[0], held_own_r, left_own_r};

  always_comb begin
    for (int w = 0; w < CW_PER_CYCLE; w++) begin
      burst[w] = |own_line[w+:3] || held_mark_r[w];
      if (w == 0) burst[w] |= held_left_r;
      if (w == CW_PER_CYCLE - 1) burst[w] |= i_valid ? join_in : held_ends_r;
    end
  end

  // RELEASE STAGE
  // The released word is registered with its burst flags and masked here, so that no input
  // port reaches the enables and data of the syndrome and tile logic.
  logic                          rls_valid_r;
  word_tag_t                     rls_tag_r;
  word_bits_t                    rls_hard_r;
  word_bits_t                    rls_relmag_r;
  logic       [CW_PER_CYCLE-1:0] rls_burst_r;
  logic                          rls_last;
  row_pair_t                     release_hard;
  row_pair_t                     release_rel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rls_valid_r <= 1'b0;
    else rls_valid_r <= release_word;
  end

  always_ff @(posedge i_clk) begin
    rls_tag_r    <= held_tag_r;
    rls_hard_r   <= held_hard_r;
    rls_relmag_r <= held_relmag_r;
    rls_burst_r  <= burst;
  end

  assign rls_last = rls_tag_r.word == LAST_WORD;

  for (genvar i = 0; i < ROWS_PER_CYCLE; i++) begin : g_row
    assign release_hard[i] = {rls_hard_r[2*i+1], rls_hard_r[2*i]};
    assign release_rel[i] = {
      rls_relmag_r[2*i+1] & {INNER_K{!rls_burst_r[2*i+1]}},
      rls_relmag_r[2*i] & {INNER_K{!rls_burst_r[2*i]}}
    };
  end

  // BLOCK MARKERS
  // Every copy of a strobe is its own flop and drives one load group in the window, so the
  // copies must not be merged.
  logic block_opens;
  logic release_last_r;
  (* keep *) logic [BLK_START_COPIES-1:0] blk_start_r;
  (* keep *) logic [BLK_DONE_COPIES-1:0] blk_done_r;

  assign block_opens = rls_valid_r && rls_tag_r.sof;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_start_r    <= '0;
      o_blk_info     <= '0;
      release_last_r <= 1'b0;
      blk_done_r     <= '0;
    end else begin
      blk_start_r    <= {BLK_START_COPIES{block_opens}};
      release_last_r <= rls_valid_r && rls_last;
      blk_done_r     <= {BLK_DONE_COPIES{release_last_r}};
      if (block_opens) begin
        o_blk_info.sos <= rls_tag_r.sos;
        o_blk_info.start_flag <= start_flag_set(rls_hard_r[0][HDR_START_LSB+:START_W]);
      end
    end
  end

  assign o_blk_start = blk_start_r;
  assign o_blk_done  = blk_done_r;

  // END OF STREAM
  // A block start clears the line, so that an end still on its way never reaches the window
  // after the next stream's first block. The clear comes from the strobe's next state, because
  // an end due in the strobe's own cycle would otherwise leave with it.
  logic [EOS_DELAY-1:0] eos_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) eos_pipe_r <= '0;
    else if (block_opens) eos_pipe_r <= '0;
    else eos_pipe_r <= {eos_pipe_r[EOS_DELAY-2:0], i_eos};
  end

  assign o_eos = eos_pipe_r[EOS_DELAY-1];

  // ROW SYNDROMES
  bfec_handoff_rsyn u_rsyn (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rls_valid_r),
      .i_word (rls_tag_r.word),
      .i_hard (release_hard),
      .o_valid(o_rsyn_valid),
      .o_rsyn (o_rsyn)
  );

  // COLUMN SYNDROMES
  bfec_handoff_csyn u_csyn (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rls_valid_r),
      .i_first(rls_tag_r.sof),
      .i_last (rls_last),
      .i_hard (release_hard),
      .o_valid(o_csyn_valid),
      .o_csyn (o_csyn)
  );

  // TILE STAGING
  bfec_handoff_tile u_tile (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rls_valid_r),
      .i_word (rls_tag_r.word),
      .i_hard (release_hard),
      .i_rel  (release_rel),
      .o_valid(o_tile_valid),
      .o_tile (o_tile)
  );

  // INNER CORRECTIONS
  word_bits_t flips_in;

  always_comb begin
    for (int w = 0; w < CW_PER_CYCLE; w++) flips_in[w] = hard_in[w] ^ i_cw[w].ch_sign;
  end

  logic [$bits(o_ev_inner_corr)-1:0] corr_count;

  bfec_handoff_corr u_corr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_flips(flips_in),
      .o_count(corr_count)
  );

  // The count waits one stage more, as the released words do, so that the next frame's first
  // word is counted after o_blk_done of the frame before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_ev_inner_corr <= '0;
    else o_ev_inner_corr <= corr_count;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic block_open_r;  // from o_blk_start to the cycle of its o_blk_done

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) block_open_r <= 1'b0;
    else if (blk_start_r[0]) block_open_r <= 1'b1;
    else if (blk_done_r[0]) block_open_r <= 1'b0;
  end

  a_strobe_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (blk_start_r == '0 || blk_start_r == '1) && (blk_done_r == '0 || blk_done_r == '1))
  else $error("block strobe copies differ");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_eos}))
  else $error("handoff valid or eos unknown");

  a_eos_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_eos))
  else $error("eos together with a word");

  a_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r && i_valid |-> i_tag.word == held_tag_r.word + 1'b1)
  else $error("words out of order");

  a_sof_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_tag.sof == (i_tag.word == 0))
  else $error("start of frame off word 0");

  a_stream_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !held_r && i_valid |-> stream_first_in)
  else $error("a stream opens without a stream-start frame");

  a_stream_closes_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && stream_first_in |-> !held_r)
  else $error("a stream starts before the previous one ended");

  a_eos_outside_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eos |-> !block_open_r)
  else $error("end of stream inside a block");

  a_eos_apart_from_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eos |-> !blk_start_r[0])
  else $error("end of stream with a block start");

  a_eos_after_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eos |-> !o_csyn_valid)
  else $error("end of stream during a column transfer");

  a_stream_closes_on_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r && i_eos |-> held_tag_r.word == LAST_WORD)
  else $error("stream ends inside a frame");
`endif

endmodule
