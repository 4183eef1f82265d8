// Lock hysteresis properties of the framer state machine, against an observer that
// counts hits and misses at the alignment positions on its own.
module bfec_framer_lock_props
  import bfec_pkg::*;
#(
    parameter int unsigned FRAME_WORDS = FRAME_CYCLES,
    parameter int unsigned OFFSET_W = $clog2(LANES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // state machine inputs
    input logic [FR_COUNT_W-1:0] i_n_lock,
    input logic [FR_COUNT_W-1:0] i_n_loss,
    input logic                  i_valid,
    input logic                  i_hunt_hit,
    input logic                  i_hunt_inv,
    input logic [  OFFSET_W-1:0] i_hunt_offset,
    input logic                  i_check_norm,
    input logic                  i_check_inv,
    input logic                  i_fail_norm,
    input logic                  i_fail_inv,

    // state machine outputs
    input logic [OFFSET_W-1:0] i_offset,
    input logic                i_out_valid,
    input logic                i_locked,
    input logic                i_inverted,
    input logic                i_ev_lock,
    input logic                i_ev_loss,
    input logic                i_ev_slip,

    // state machine registers
    input logic [                    1:0] i_state,
    input logic [$clog2(FRAME_WORDS)-1:0] i_word,
    input logic [         FR_COUNT_W-1:0] i_count
);

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned RUN_W = FR_COUNT_W + 1;
  localparam logic [1:0] HUNT = 2'd0;
  localparam logic [1:0] PRESYNC = 2'd1;
  localparam logic [1:0] LOCK = 2'd2;

  // OBSERVER
  // The observer follows the word grid from each hunt hit and applies the hit, slip and
  // miss rules itself. It takes only the HUNT or LOCK phase from the state machine.
  logic [  WORD_W-1:0] obs_word_r;
  logic                obs_inverted_r;
  logic [   RUN_W-1:0] obs_hits_r;  // consecutive hits since the hunt hit
  logic [   RUN_W-1:0] obs_misses_r;  // consecutive misses in LOCK
  logic [OFFSET_W-1:0] obs_offset_r;

  logic                hunting;
  logic                locked;
  logic [  WORD_W-1:0] word_inc;
  logic                slot;
  logic                accept;
  logic                hit_same;
  logic                hit_other;
  logic                fail_same;
  logic                slip;
  logic                lock_hit;
  logic                lock_miss;
  logic [   RUN_W-1:0] n_lock_eff;
  logic [   RUN_W-1:0] n_loss_eff;

  assign hunting    = i_state == HUNT;
  assign locked     = i_state == LOCK;
  assign word_inc   = obs_word_r + 1'b1;
  assign slot       = i_valid && !hunting && word_inc == '0;
  assign accept     = i_valid && hunting && i_hunt_hit;
  assign hit_same   = obs_inverted_r ? i_check_inv : i_check_norm;
  assign hit_other  = obs_inverted_r ? i_check_norm : i_check_inv;
  assign fail_same  = obs_inverted_r ? i_fail_inv : i_fail_norm;
  assign slip       = slot && locked && !hit_same && hit_other && fail_same;
  assign lock_hit   = slot && locked && (hit_same || slip);
  assign lock_miss  = slot && locked && !lock_hit;
  assign n_lock_eff = (i_n_lock == '0) ? RUN_W'(1) : RUN_W'(i_n_lock);
  assign n_loss_eff = (i_n_loss == '0) ? RUN_W'(1) : RUN_W'(i_n_loss);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      obs_word_r     <= '0;
      obs_inverted_r <= 1'b0;
      obs_hits_r     <= '0;
      obs_misses_r   <= '0;
      obs_offset_r   <= '0;
    end else begin
      if (i_valid) obs_word_r <= accept ? '0 : word_inc;

      if (accept) obs_inverted_r <= i_hunt_inv;
      else if (slip) obs_inverted_r <= !obs_inverted_r;

      if (accept) obs_offset_r <= i_hunt_offset;

      if (accept) obs_hits_r <= RUN_W'(1);
      else if (slot && !locked) obs_hits_r <= hit_same ? obs_hits_r + 1'b1 : '0;

      if (accept || lock_hit) obs_misses_r <= '0;
      else if (lock_miss) obs_misses_r <= obs_misses_r + 1'b1;
    end
  end

  // STEP RECORD
  logic             lock_due_r;  // the last step met N_LOCK consecutive hits
  logic             loss_due_r;  // the last step met N_LOSS consecutive misses
  logic             lock_hit_r;
  logic             slip_r;
  logic [RUN_W-1:0] n_lock_step_r;
  logic [RUN_W-1:0] n_loss_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_due_r    <= 1'b0;
      loss_due_r    <= 1'b0;
      lock_hit_r    <= 1'b0;
      slip_r        <= 1'b0;
      n_lock_step_r <= RUN_W'(1);
      n_loss_step_r <= RUN_W'(1);
    end else begin
      lock_due_r <= (accept && n_lock_eff == RUN_W'(1)) ||
          (slot && i_state == PRESYNC && hit_same && obs_hits_r + 1'b1 >= n_lock_eff);
      loss_due_r <= lock_miss && obs_misses_r + 1'b1 >= n_loss_eff;
      lock_hit_r <= lock_hit;
      slip_r <= slip;
      n_lock_step_r <= n_lock_eff;
      n_loss_step_r <= n_loss_eff;
    end
  end

  // PROPERTIES, ONE EXPRESSION EACH
  a_state_legal :
  assert property (@(posedge i_clk) !i_rst_n || i_state != 2'd3);

  a_release_locked :
  assert property (@(posedge i_clk) !i_rst_n || !i_out_valid || (i_locked && i_state == LOCK));

  a_lock_after_hits :
  assert property (@(posedge i_clk) !i_rst_n || !i_ev_lock || obs_hits_r >= n_lock_step_r);

  a_lock_when_due :
  assert property (@(posedge i_clk) !i_rst_n || lock_due_r == i_ev_lock);

  a_loss_after_misses :
  assert property (@(posedge i_clk) !i_rst_n || !i_ev_loss || obs_misses_r >= n_loss_step_r);

  a_loss_when_due :
  assert property (@(posedge i_clk) !i_rst_n || loss_due_r == i_ev_loss);

  a_hit_clears_misses :
  assert property (@(posedge i_clk) !i_rst_n || !lock_hit_r || i_count == '0);

  a_word_grid :
  assert property (@(posedge i_clk) !i_rst_n || hunting || i_word == obs_word_r);

  a_slip_rule :
  assert property (@(posedge i_clk) !i_rst_n || slip_r == i_ev_slip);

  a_polarity :
  assert property (@(posedge i_clk) !i_rst_n || i_inverted == obs_inverted_r);

  a_offset :
  assert property (@(posedge i_clk) !i_rst_n || hunting || i_offset == obs_offset_r);

  a_locked_flag :
  assert property (@(posedge i_clk) !i_rst_n || i_locked == locked);

  a_events_apart :
  assert property (@(posedge i_clk) !i_rst_n || !(i_ev_lock && i_ev_loss) && !(i_ev_loss && i_out_valid));

  // THE SAME AS SEQUENCES
`ifndef FORMAL
  s_release_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> i_locked);

  s_lock_after_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_locked
  ) |-> i_ev_lock && obs_hits_r >= $past(
      n_lock_eff
  ));

  s_lock_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && n_lock_eff == 1) || (slot && i_state == PRESYNC && hit_same &&
      obs_hits_r + 1'b1 >= n_lock_eff) |=> i_ev_lock && i_locked);

  s_loss_after_misses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      i_locked
  ) |-> i_ev_loss && obs_misses_r >= $past(
      n_loss_eff
  ));

  s_loss_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_miss && obs_misses_r + 1'b1 >= n_loss_eff |=> i_ev_loss && !i_locked);

  s_hit_clears_misses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_hit |=> i_count == '0);

  s_miss_keeps_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_miss && obs_misses_r + 1'b1 < n_loss_eff |=> i_locked && !i_ev_loss);
`endif

endmodule
