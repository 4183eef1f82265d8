// Reset check of the window commit stages netlist from unknown state.
module bfec_sc_win_commit_reset_tb;
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;

  localparam int unsigned PUSHES = BANKS * (DEC_LANES + DQ_CROSS);

  logic clk;
  logic rst_n;
  logic idle;

  slot_t [PASS_SETS+1:0] slot_tab;
  feed_t [DEC_LANES-1:0][LANE_CODES-1:0] feed;
  logic [BANKS-1:0][DQ_CNT_W-1:0] dq_count_next;
  logic [DEC_LANES-1:0][LANE_CODES-1:0] commit;
  logic [LANE_CODES-1:0] ret_stale;
  delta_t [CROSS_DELTAS-1:0] mark;
  dq_entry_t [BANKS-1:0][DEC_LANES+DQ_CROSS-1:0] push;
  logic [$clog2(CROSS_DELTAS+1)-1:0] ev_flips;
  logic [$clog2(DECODERS+1)-1:0] ev_veto;
  logic [$clog2(DECODERS+1)-1:0] ev_stale;
  logic [$clog2(DECODERS+1)-1:0] ev_refused;
  logic [CROSS_DELTAS-1:0] mark_valid;
  logic [PUSHES-1:0] push_valid;

  // IDLE INPUTS
  // The slot table comes from block indices that restart at 0, and the queues are empty.
  // The stages take the candidate bit of a feed as control, so it is idle with the valid
  // bit. Stale bits answer queries of codes in flight and stay unknown.
  always_comb begin
    for (int unsigned set = 0; set < PASS_SETS + 2; set++) slot_tab[set] = idle ? slot_t'(set) : 'x;

    feed = 'x;
    for (int unsigned lane = 0; lane < DEC_LANES; lane++) begin
      for (int unsigned code = 0; code < LANE_CODES; code++) begin
        feed[lane][code].valid = idle ? 1'b0 : 1'bx;
        feed[lane][code].cand  = idle ? 1'b0 : 1'bx;
      end
    end
  end

  assign dq_count_next = idle ? '0 : 'x;

  bfec_sc_win_commit u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_slot_tab(slot_tab),
      .i_feed(feed),
      .o_query_ofs(),
      .o_query_code(),
      .i_query_bit(),
      .i_dq_count_next(dq_count_next),
      .o_commit(commit),
      .o_ret_stale(ret_stale),
      .o_ret_code(),
      .o_mark(mark),
      .o_push(push),
      .o_ev_flips(ev_flips),
      .o_ev_veto(ev_veto),
      .o_ev_stale(ev_stale),
      .o_ev_refused(ev_refused)
  );

  // CONTROL OUTPUTS
  // A mark or queue input counts only when its valid bit is set.
  always_comb begin
    for (int unsigned delta = 0; delta < CROSS_DELTAS; delta++) begin
      mark_valid[delta] = mark[delta].valid;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned input_index = 0; input_index < DEC_LANES + DQ_CROSS; input_index++) begin
        push_valid[bank*(DEC_LANES+DQ_CROSS)+input_index] = push[bank][input_index].valid;
      end
    end
  end

  bfec_gls_reset_check #(
      .WIDTH(DECODERS + LANE_CODES + CROSS_DELTAS + PUSHES + $bits(ev_flips) + 3 * $bits(ev_veto)),
      .NAMES("commit ret_stale mark_valid push_valid ev_flips ev_veto ev_stale ev_refused")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({
        commit, ret_stale, mark_valid, push_valid, ev_flips, ev_veto, ev_stale, ev_refused
      })
  );

endmodule
