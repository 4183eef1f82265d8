// Frame alignment search, lock state machine and frame-aligned LLR output.
module bfec_framer
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input rx_cfg_t i_cfg,

    input logic             i_valid,
    input llr_t [LANES-1:0] i_llr,

    output logic                  o_valid,
    output word_tag_t             o_tag,
    output logic                  o_eos,
    output llr_t      [LANES-1:0] o_llr,

    output logic o_locked,
    output logic o_inverted,
    output logic o_ev_lock,
    output logic o_ev_loss,
    output logic o_ev_slip
);

  localparam int unsigned OFFSET_W = $clog2(LANES);
  localparam int unsigned PAIR_LANES = 2 * LANES - 1;  // a word and all but the last lane of the next
  localparam int unsigned DECIDE = 6;  // stage at which the state machine sees a pair
  localparam int unsigned ZERO_FIRST = HDR_START_LSB + START_W;  // zero bits of the header
  localparam int unsigned ZERO_BITS = HDR_BITS - ZERO_FIRST;
  localparam int unsigned ZERO_LINE = info_line(ZERO_FIRST);
  localparam int unsigned ZERO_LIMIT = 22;  // a quarter of the zero bits
  localparam int unsigned ZERO_LANES = LANES + ZERO_BITS - 1;

  // CONFIGURATION
  // The copies load in every cycle without a reset, because i_rst_n arrives late behind the
  // hold buffers of its port. No pair reads them before they have loaded i_cfg out of reset.
  logic [FR_THRESH_W-1:0] thresh_r;
  logic [ FR_COUNT_W-1:0] n_lock_r;
  logic [ FR_COUNT_W-1:0] n_loss_r;
  logic                   cfg_unused;

  always_ff @(posedge i_clk) begin
    thresh_r <= i_cfg.fr_thresh;
    n_lock_r <= i_cfg.n_lock;
    n_loss_r <= i_cfg.n_loss;
  end

  assign cfg_unused = ^{i_cfg.rx_en, i_cfg.rel_thresh, i_cfg.n_burst};

  // INPUT WORDS
  // A pair is the previous valid word and the newest one. Every stage below works on pairs.
  // The word register loads in every cycle to keep i_valid, which arrives late behind hold
  // buffers, off its 5,760 enables. The word is good only while word_valid_r[1] is set, so
  // every register that keeps a word across a gap loads on that bit.
  llr_t [      LANES-1:0] word_r;
  logic [      LANES-1:0] word_sign;  // LLR below zero
  logic [      LANES-1:0] word_pos;  // LLR above zero
  logic [      LANES-1:0] prev_sign_r;
  logic [LANES-1:INNER_N] prev_pos_r;
  logic                   have_word_r;
  logic [       DECIDE:1] word_valid_r;
  logic [       DECIDE:1] pair_valid_r;

  always_ff @(posedge i_clk) begin
    word_r <= i_llr;
  end

  always_ff @(posedge i_clk) begin
    if (word_valid_r[1]) begin
      prev_sign_r <= word_sign;
      prev_pos_r  <= word_pos[LANES-1:INNER_N];
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      word_sign[l] = word_r[l][LLR_W-1];
      word_pos[l]  = !word_r[l][LLR_W-1] && word_r[l][LLR_W-2:0] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_word_r  <= 1'b0;
      word_valid_r <= '0;
      pair_valid_r <= '0;
    end else begin
      if (i_valid) have_word_r <= 1'b1;
      word_valid_r <= {word_valid_r[DECIDE-1:1], i_valid};
      pair_valid_r <= {pair_valid_r[DECIDE-1:1], i_valid && have_word_r};
    end
  end

  // CORRELATION AT EVERY OFFSET
  logic [LANES+AW_W-2:0] window;
  logic [     LANES-1:0] hit_norm;
  logic [     LANES-1:0] hit_inv;

  assign window = {word_sign[AW_W-2:0], prev_sign_r};

  bfec_framer_corr u_corr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_thresh(thresh_r),
      .i_enable(pair_valid_r[2]),
      .i_window(window),
      .o_hit_norm(hit_norm),
      .o_hit_inv(hit_inv)
  );

  // HUNT AND CHECK PICK
  // The zero bits of the header at every offset are read from the pair in the delay line,
  // which holds it at stage 4.
  llr_t [     LANES-1:0] delay_r  [DECIDE-1];
  llr_t [ZERO_LANES-1:0] zero_llr;
  logic [ZERO_LANES-1:0] zero_neg;
  logic [ZERO_LANES-1:0] zero_pos;

  assign zero_llr = {delay_r[2][ZERO_LINE+ZERO_LANES-LANES-1:0], delay_r[3][LANES-1:ZERO_LINE]};

  always_comb begin
    for (int l = 0; l < ZERO_LANES; l++) begin
      zero_neg[l] = zero_llr[l][LLR_W-1];
      zero_pos[l] = !zero_llr[l][LLR_W-1] && zero_llr[l][LLR_W-2:0] != '0;
    end
  end

  logic [OFFSET_W-1:0] offset;
  logic [OFFSET_W-1:0] offset_nxt;
  logic                hunt_hit;
  logic                hunt_inv;
  logic [OFFSET_W-1:0] hunt_offset;
  logic                check_norm;
  logic                check_inv;

  bfec_framer_pick #(
      .OFFSET_W  (OFFSET_W),
      .ZERO_BITS (ZERO_BITS),
      .ZERO_LIMIT(ZERO_LIMIT)
  ) u_pick (
      .i_clk(i_clk),
      .i_enable(pair_valid_r[5:3]),
      .i_hit_norm(hit_norm),
      .i_hit_inv(hit_inv),
      .i_offset(offset),
      .i_zero_neg(zero_neg),
      .i_zero_pos(zero_pos),
      .o_hunt_hit(hunt_hit),
      .o_hunt_inv(hunt_inv),
      .o_hunt_offset(hunt_offset),
      .o_check_norm(check_norm),
      .o_check_inv(check_inv)
  );

  // SLIP TEST
  logic [PAIR_LANES-INNER_N-1:0] slip_neg;
  logic [PAIR_LANES-INNER_N-1:0] slip_pos;
  logic                          slip_fail_norm;
  logic                          slip_fail_inv;
  logic                          fail_norm;
  logic                          fail_inv;

  assign slip_neg = {word_sign[LANES-2:0], prev_sign_r[LANES-1:INNER_N]};
  assign slip_pos = {word_pos[LANES-2:0], prev_pos_r};

  bfec_framer_slip #(
      .OFFSET_W(OFFSET_W)
  ) u_slip (
      .i_clk(i_clk),
      .i_enable(pair_valid_r[4:1]),
      .i_neg(slip_neg),
      .i_pos(slip_pos),
      .i_offset(offset),
      .o_fail_norm(slip_fail_norm),
      .o_fail_inv(slip_fail_inv)
  );

  // The slip result waits one stage for the hunt qualification.
  always_ff @(posedge i_clk) begin
    if (pair_valid_r[DECIDE-1]) begin
      fail_norm <= slip_fail_norm;
      fail_inv  <= slip_fail_inv;
    end
  end

  // LOCK STATE MACHINE
  logic                  lock_valid;
  logic                  lock_sof;
  logic                  lock_sos;
  logic [WORD_IDX_W-1:0] lock_word;
  logic                  lock_locked;
  logic                  lock_inverted;
  logic                  lock_ev_lock;
  logic                  lock_ev_loss;
  logic                  lock_ev_slip;

  bfec_framer_lock #(
      .FRAME_WORDS(FRAME_CYCLES),
      .OFFSET_W(OFFSET_W)
  ) u_lock (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_n_lock(n_lock_r),
      .i_n_loss(n_loss_r),
      .i_valid(pair_valid_r[DECIDE]),
      .i_hunt_hit(hunt_hit),
      .i_hunt_inv(hunt_inv),
      .i_hunt_offset(hunt_offset),
      .i_check_norm(check_norm),
      .i_check_inv(check_inv),
      .i_fail_norm(fail_norm),
      .i_fail_inv(fail_inv),
      .o_offset(offset),
      .o_offset_nxt(offset_nxt),
      .o_valid(lock_valid),
      .o_sof(lock_sof),
      .o_sos(lock_sos),
      .o_word(lock_word),
      .o_locked(lock_locked),
      .o_inverted(lock_inverted),
      .o_ev_lock(lock_ev_lock),
      .o_ev_loss(lock_ev_loss),
      .o_ev_slip(lock_ev_slip)
  );

  // WORD DELAY TO THE DECISION
  // The LLRs wait for the hunt result, so the frame that locks at its first hit is aligned
  // with the offset found in it.
  llr_t [LANES-1:0] decide_word;
  llr_t [LANES-1:0] decide_prev_r;

  always_ff @(posedge i_clk) begin
    if (word_valid_r[1]) delay_r[0] <= word_r;
    for (int d = 1; d < DECIDE - 1; d++) begin
      if (word_valid_r[d+1]) delay_r[d] <= delay_r[d-1];
    end
  end

  assign decide_word = delay_r[DECIDE-2];

  always_ff @(posedge i_clk) begin
    if (word_valid_r[DECIDE]) decide_prev_r <= decide_word;
  end

  // REALIGN
  llr_t [PAIR_LANES-1:0] pair;
  llr_t [     LANES-1:0] aligned;

  assign pair = {decide_word[LANES-2:0], decide_prev_r};

  bfec_framer_shift #(
      .W(LLR_W),
      .OUT_LANES(LANES),
      .OFFSET_W(OFFSET_W),
      .IN_LANES(PAIR_LANES)
  ) u_shift (
      .i_clk(i_clk),
      .i_enable(pair_valid_r[DECIDE]),
      .i_data(pair),
      .i_offset(offset_nxt),
      .o_data(aligned)
  );

  // POLARITY AND OUTPUT
  // Negation saturates at +15, which is the complement of -16.
  llr_t [LANES-1:0] restored;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (!lock_inverted) restored[l] = aligned[l];
      else if (aligned[l] == llr_t'(-16)) restored[l] = ~aligned[l];
      else restored[l] = -aligned[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (lock_valid) o_llr <= restored;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid    <= 1'b0;
      o_tag      <= '0;
      o_eos      <= 1'b0;
      o_locked   <= 1'b0;
      o_inverted <= 1'b0;
      o_ev_lock  <= 1'b0;
      o_ev_loss  <= 1'b0;
      o_ev_slip  <= 1'b0;
    end else begin
      o_valid    <= lock_valid;
      o_tag      <= '{sof: lock_sof, sos: lock_sos, word: lock_word};
      o_eos      <= lock_ev_loss;
      o_locked   <= lock_locked;
      o_inverted <= lock_inverted;
      o_ev_lock  <= lock_ev_lock;
      o_ev_loss  <= lock_ev_loss;
      o_ev_slip  <= lock_ev_slip;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_llr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_llr))
  else $error("valid input word with unknown LLRs");

  a_pair_after_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_valid_r[1] |-> word_valid_r[1])
  else $error("pair taken in a cycle without a valid word");

  // The copies have no reset, so every pair must find them loaded out of reset and known.
  a_cfg_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_valid_r[1] || pair_valid_r[DECIDE] |->
      $past(
      i_rst_n
  ) && !$isunknown(
      {thresh_r, n_lock_r, n_loss_r}
  ))
  else $error("configuration copy read before it was loaded");

  a_pair_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_valid_r[1] |-> !$isunknown(
      {word_r, prev_sign_r, prev_pos_r}
  ))
  else $error("pair taken from a word that was not valid");

  a_release_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_locked)
  else $error("word released while not locked");

  a_eos_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eos |-> !o_valid)
  else $error("end of stream together with a word");

  a_eos_after_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eos |-> $past(o_locked))
  else $error("end of stream without a stream");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_llr))
  else $error("released word with unknown LLRs");

  a_sof_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_tag.sof == (o_tag.word == 0))
  else $error("start of frame away from word 0");
`endif

endmodule
