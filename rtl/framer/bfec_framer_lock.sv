// Hunt, presync and lock state machine of the framer, one step per valid word pair.
module bfec_framer_lock
  import bfec_pkg::*;
#(
    parameter int unsigned FRAME_WORDS = FRAME_CYCLES,  // a power of two
    parameter int unsigned OFFSET_W = $clog2(LANES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [FR_COUNT_W-1:0] i_n_lock,
    input logic [FR_COUNT_W-1:0] i_n_loss,

    input logic                i_valid,
    input logic                i_hunt_hit,
    input logic                i_hunt_inv,
    input logic [OFFSET_W-1:0] i_hunt_offset,
    input logic                i_check_norm,   // hit as received at the recorded offset
    input logic                i_check_inv,    // inverted hit at the recorded offset
    input logic                i_fail_norm,    // codewords 1 to 3 fail as received
    input logic                i_fail_inv,     // codewords 1 to 3 fail once inverted

    output logic [OFFSET_W-1:0] o_offset,     // recorded offset
    output logic [OFFSET_W-1:0] o_offset_nxt, // offset that applies to this pair

    output logic                           o_valid,     // the pair is released
    output logic                           o_sof,
    output logic                           o_sos,
    output logic [$clog2(FRAME_WORDS)-1:0] o_word,
    output logic                           o_locked,
    output logic                           o_inverted,
    output logic                           o_ev_lock,
    output logic                           o_ev_loss,
    output logic                           o_ev_slip
);

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned COUNT_W = FR_COUNT_W;

  // The word counter wraps at the frame length.
  if (FRAME_WORDS != (1 << WORD_W)) begin : g_frame_words_check
    $error("bfec_framer_lock: FRAME_WORDS %0d is no power of two", FRAME_WORDS);
  end

  typedef enum logic [1:0] {
    HUNT    = 2'd0,
    PRESYNC = 2'd1,
    LOCK    = 2'd2
  } state_e;

  // STATE
  state_e                state_r;
  logic   [  WORD_W-1:0] word_r;  // index of the last pair in its frame
  logic   [ COUNT_W-1:0] count_r;  // hits in PRESYNC, misses in LOCK
  logic   [OFFSET_W-1:0] offset_r;
  logic                  inverted_r;
  logic                  sos_r;  // the current frame opens a stream

  // TESTS AT THE RECORDED POSITION
  logic   [  WORD_W-1:0] word_inc;
  logic                  check;
  logic                  hit_same;  // hit in the recorded polarity
  logic                  hit_other;
  logic                  cw_fail;
  logic   [   COUNT_W:0] count_inc;
  logic                  lock_reached;
  logic                  loss_reached;

  always_comb begin
    word_inc = word_r + 1'b1;
    check = state_r != HUNT && word_inc == '0;
    hit_same = inverted_r ? i_check_inv : i_check_norm;
    hit_other = inverted_r ? i_check_norm : i_check_inv;
    cw_fail = inverted_r ? i_fail_inv : i_fail_norm;
    count_inc = {1'b0, count_r} + 1'b1;
    lock_reached = count_inc >= {1'b0, i_n_lock};
    loss_reached = count_inc >= {1'b0, i_n_loss};
  end

  // NEXT STATE
  state_e                state_nxt;
  logic   [  WORD_W-1:0] word_nxt;
  logic   [ COUNT_W-1:0] count_nxt;
  logic   [OFFSET_W-1:0] offset_nxt;
  logic                  inverted_nxt;
  logic                  sos_nxt;
  logic                  ev_lock;
  logic                  ev_loss;
  logic                  ev_slip;

  always_comb begin
    state_nxt = state_r;
    word_nxt = word_r;
    count_nxt = count_r;
    offset_nxt = offset_r;
    inverted_nxt = inverted_r;
    sos_nxt = sos_r;
    ev_lock = 1'b0;
    ev_loss = 1'b0;
    ev_slip = 1'b0;

    if (i_valid) begin
      word_nxt = word_inc;
      unique case (state_r)
        HUNT: begin
          if (i_hunt_hit) begin
            word_nxt = '0;
            offset_nxt = i_hunt_offset;
            inverted_nxt = i_hunt_inv;
            if (i_n_lock <= COUNT_W'(1)) begin
              state_nxt = LOCK;
              count_nxt = '0;
              sos_nxt   = 1'b1;
              ev_lock   = 1'b1;
            end else begin
              state_nxt = PRESYNC;
              count_nxt = COUNT_W'(1);
            end
          end
        end

        PRESYNC: begin
          if (check) begin
            if (!hit_same) begin
              state_nxt = HUNT;
              count_nxt = '0;
            end else if (lock_reached) begin
              state_nxt = LOCK;
              count_nxt = '0;
              sos_nxt   = 1'b1;
              ev_lock   = 1'b1;
            end else begin
              count_nxt = count_inc[COUNT_W-1:0];
            end
          end
        end

        LOCK: begin
          if (check) begin
            sos_nxt = 1'b0;
            if (hit_same) begin
              count_nxt = '0;
            end else if (hit_other && cw_fail) begin
              inverted_nxt = !inverted_r;
              count_nxt = '0;
              ev_slip = 1'b1;
            end else if (loss_reached) begin
              state_nxt = HUNT;
              count_nxt = '0;
              ev_loss   = 1'b1;
            end else begin
              count_nxt = count_inc[COUNT_W-1:0];
            end
          end
        end

        default: begin
          state_nxt = HUNT;
          count_nxt = '0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= HUNT;
      word_r     <= '0;
      count_r    <= '0;
      offset_r   <= '0;
      inverted_r <= 1'b0;
      sos_r      <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      word_r     <= word_nxt;
      count_r    <= count_nxt;
      offset_r   <= offset_nxt;
      inverted_r <= inverted_nxt;
      sos_r      <= sos_nxt;
    end
  end

  // PAIR RESULT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid   <= 1'b0;
      o_sof     <= 1'b0;
      o_sos     <= 1'b0;
      o_word    <= '0;
      o_ev_lock <= 1'b0;
      o_ev_loss <= 1'b0;
      o_ev_slip <= 1'b0;
    end else begin
      o_valid   <= i_valid && state_nxt == LOCK;
      o_sof     <= word_nxt == '0;
      o_sos     <= sos_nxt;
      o_word    <= word_nxt;
      o_ev_lock <= ev_lock;
      o_ev_loss <= ev_loss;
      o_ev_slip <= ev_slip;
    end
  end

  assign o_offset     = offset_r;
  assign o_offset_nxt = offset_nxt;
  assign o_locked     = state_r == LOCK;
  assign o_inverted   = inverted_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Antecedents that reach into the next cycle also sample the reset, because disable iff
  // misses a reset that is low for a single cycle.
  logic [COUNT_W:0] n_lock_eff;
  logic [COUNT_W:0] n_loss_eff;

  assign n_lock_eff = (i_n_lock == '0) ? (COUNT_W + 1)'(1) : {1'b0, i_n_lock};
  assign n_loss_eff = (i_n_loss == '0) ? (COUNT_W + 1)'(1) : {1'b0, i_n_loss};

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {HUNT, PRESYNC, LOCK})
  else $error("illegal framer state");

  a_release_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_locked)
  else $error("pair released while not locked");

  a_hunt_to_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state_r == HUNT && state_nxt == LOCK |-> i_hunt_hit && n_lock_eff == 1)
  else $error("hunt went to LOCK without a hit or with N_LOCK above 1");

  a_presync_to_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == PRESYNC && state_nxt == LOCK |->
      i_valid && check && hit_same && count_inc >= n_lock_eff)
  else $error("LOCK entered before N_LOCK consecutive hits");

  a_presync_counts_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == PRESYNC |-> count_r >= 1)
  else $error("presync without a counted hit");

  a_presync_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == HUNT && state_nxt == PRESYNC |-> i_valid && i_hunt_hit && count_nxt == 1)
  else $error("presync entered without a hunt hit");

  a_presync_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state_r == PRESYNC && check && !hit_same |=> state_r == HUNT)
  else $error("presync miss did not return to HUNT");

  a_lock_to_hunt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LOCK && state_nxt != LOCK |->
      i_valid && check && !hit_same && !(hit_other && cw_fail) && count_inc >= n_loss_eff)
  else $error("lock lost before N_LOSS consecutive misses");

  a_hit_clears_misses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state_r == LOCK && check && (hit_same || hit_other && cw_fail) |=> count_r == 0)
  else $error("a hit in LOCK left the miss count set");

  a_slip_needs_failed_checks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_slip |-> state_r == LOCK && check && !hit_same && hit_other && cw_fail)
  else $error("slip without an inverted hit and failing codewords");

  a_polarity_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != HUNT && !ev_slip |=> $stable(
      inverted_r
  ))
  else $error("polarity changed outside the hunt and the slip rule");

  a_offset_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && state_r != HUNT |=> $stable(
      offset_r
  ))
  else $error("offset changed outside the hunt");

  a_events_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_ev_lock, o_ev_loss, o_ev_slip}
  ) && !(o_ev_loss && o_valid))
  else $error("framer events collide");
`endif

endmodule
