// Reset check of the window stripe records netlist from unknown state.
module bfec_sc_win_rec_reset_tb;
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic busy;
  logic [TAU_W-1:0] tau;
  logic [Q_W-1:0] q_last;
  slot_t [PASS_SETS+1:0] slot_tab;
  logic stripe_valid;
  logic [DECODERS-1:0] dec_valid;
  logic [DEC_LANES-1:0][LANE_CODES-1:0] commit;
  feed_t [DEC_LANES-1:0][LANE_CODES-1:0] feed;
  logic [DECODERS-1:0] feed_valid;
  logic [DECODERS-1:0] feed_cand;
  logic rel_rd;
  logic rmw_rd;
  logic rmw_wr;
  logic [WIN_SLOTS-1:0][DEC_LANES-1:0][SIDES-1:0] rmw_hit;

  // IDLE INPUTS
  // The schedule's cycle and last stripe are known out of reset, at values the documents
  // leave open, so each run holds one random value.
  logic [TAU_W-1:0] idle_tau;
  logic [Q_W-1:0] idle_q_last;

  initial begin
    idle_tau = TAU_W'($urandom);
    idle_q_last = Q_W'($urandom);
  end

  assign busy = idle ? 1'b0 : 1'bx;
  assign tau = idle ? idle_tau : 'x;
  assign q_last = idle ? idle_q_last : 'x;
  assign stripe_valid = idle ? 1'b0 : 1'bx;
  assign dec_valid = idle ? '0 : 'x;
  assign commit = idle ? '0 : 'x;

  // The slot table comes from block indices that restart at 0.
  always_comb begin
    for (int unsigned set = 0; set < PASS_SETS + 2; set++) begin
      slot_tab[set] = idle ? slot_t'(set) : 'x;
    end
  end

  bfec_sc_win_rec u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_busy(busy),
      .i_tau(tau),
      .i_q_last(q_last),
      .i_slot_tab(slot_tab),
      .i_stripe_valid(stripe_valid),
      .i_stripe(),
      .i_dec_valid(dec_valid),
      .i_dec_loc(),
      .i_dec_syn(),
      .i_rel_row(),
      .i_rel_col(),
      .o_feed(feed),
      .i_commit(commit),
      .o_rel_rd(rel_rd),
      .o_rel_lanes(),
      .o_rmw_rd(rmw_rd),
      .o_rmw_wr(rmw_wr),
      .o_rmw_hit(rmw_hit),
      .o_rmw_s(),
      .o_rmw_codes()
  );

  // CONTROL OUTPUTS
  // The commit stages read the valid and candidate bits of a feed as control, and the rest
  // of it as data. The slot owners of the access record drive the memory's macro enables, and
  // the stripe, lanes and flip codes count only under the memory strobes. The feed leaves
  // registers that a reset clears, so every input stays unknown until reset is released.
  always_comb begin
    for (int unsigned lane = 0; lane < DEC_LANES; lane++) begin
      for (int unsigned code = 0; code < LANE_CODES; code++) begin
        feed_valid[lane*LANE_CODES+code] = feed[lane][code].valid;
        feed_cand[lane*LANE_CODES+code]  = feed[lane][code].cand;
      end
    end
  end

  bfec_gls_reset_check #(
      .WIDTH(3 + $bits(rmw_hit) + 2 * DECODERS),
      .NAMES("rel_rd rmw_rd rmw_wr rmw_hit feed_valid feed_cand"),
      .IDLE_IN_RESET(0)
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({rel_rd, rmw_rd, rmw_wr, rmw_hit, feed_valid, feed_cand})
  );

endmodule
