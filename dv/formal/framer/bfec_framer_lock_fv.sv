// Proof harness of the framer lock state machine: a frame of four words, free inputs.
module bfec_framer_lock_fv
  import bfec_pkg::*;
#(
    parameter int unsigned FRAME_WORDS = 4,
    parameter int unsigned OFFSET_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [FR_COUNT_W-1:0] i_n_lock,
    input logic [FR_COUNT_W-1:0] i_n_loss,
    input logic                  i_valid,
    input logic                  i_hunt_hit,
    input logic                  i_hunt_inv,
    input logic [  OFFSET_W-1:0] i_hunt_offset,
    input logic                  i_check_norm,
    input logic                  i_check_inv,
    input logic                  i_fail_norm,
    input logic                  i_fail_inv
);

  // START IN RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // STATE MACHINE
  logic [           OFFSET_W-1:0] offset;
  logic [           OFFSET_W-1:0] offset_nxt;
  logic                           out_valid;
  logic                           sof;
  logic                           sos;
  logic [$clog2(FRAME_WORDS)-1:0] word;
  logic                           locked;
  logic                           inverted;
  logic                           ev_lock;
  logic                           ev_loss;
  logic                           ev_slip;

  bfec_framer_lock #(
      .FRAME_WORDS(FRAME_WORDS),
      .OFFSET_W(OFFSET_W)
  ) u_lock (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_n_lock(i_n_lock),
      .i_n_loss(i_n_loss),
      .i_valid(i_valid),
      .i_hunt_hit(i_hunt_hit),
      .i_hunt_inv(i_hunt_inv),
      .i_hunt_offset(i_hunt_offset),
      .i_check_norm(i_check_norm),
      .i_check_inv(i_check_inv),
      .i_fail_norm(i_fail_norm),
      .i_fail_inv(i_fail_inv),
      .o_offset(offset),
      .o_offset_nxt(offset_nxt),
      .o_valid(out_valid),
      .o_sof(sof),
      .o_sos(sos),
      .o_word(word),
      .o_locked(locked),
      .o_inverted(inverted),
      .o_ev_lock(ev_lock),
      .o_ev_loss(ev_loss),
      .o_ev_slip(ev_slip)
  );

  // PROPERTIES
  bfec_framer_lock_props #(
      .FRAME_WORDS(FRAME_WORDS),
      .OFFSET_W(OFFSET_W)
  ) u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_n_lock(i_n_lock),
      .i_n_loss(i_n_loss),
      .i_valid(i_valid),
      .i_hunt_hit(i_hunt_hit),
      .i_hunt_inv(i_hunt_inv),
      .i_hunt_offset(i_hunt_offset),
      .i_check_norm(i_check_norm),
      .i_check_inv(i_check_inv),
      .i_fail_norm(i_fail_norm),
      .i_fail_inv(i_fail_inv),
      .i_offset(offset),
      .i_out_valid(out_valid),
      .i_locked(locked),
      .i_inverted(inverted),
      .i_ev_lock(ev_lock),
      .i_ev_loss(ev_loss),
      .i_ev_slip(ev_slip),
      .i_state(u_lock.state_r),
      .i_word(u_lock.word_r),
      .i_count(u_lock.count_r)
  );

endmodule
