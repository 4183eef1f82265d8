// Staircase window: block store, syndrome store, decoding passes with ten decoders, drain.
module bfec_sc_window
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input logic                      i_clk,
    input logic [WIN_RST_COPIES-1:0] i_rst_n,

    // handoff
    input logic      [BLK_START_COPIES-1:0] i_blk_start,
    input blk_info_t                        i_blk_info,
    input logic      [ BLK_DONE_COPIES-1:0] i_blk_done,
    input logic                             i_eos,
    input logic                             i_tile_valid,
    input tile_wr_t                         i_tile,
    input logic      [  ROWS_PER_CYCLE-1:0] i_rsyn_valid,
    input row_syn_t  [  ROWS_PER_CYCLE-1:0] i_rsyn,
    input logic                             i_csyn_valid,
    input col_syn_t                         i_csyn,

    // drain
    output logic   o_drain_valid,
    output drain_t o_drain,

    // events
    output logic [$clog2(DECODERS*SC_T+1)-1:0] o_ev_flips,
    output logic [$clog2(DECODERS+1)-1:0] o_ev_veto,
    output logic [$clog2(DECODERS+1)-1:0] o_ev_stale,
    output logic [$clog2(DECODERS+1)-1:0] o_ev_refused,
    output logic o_ev_unreplayed
);

  localparam int unsigned SPACE_W = $clog2(PASS_SPACING + 1);
  localparam int unsigned ASSIGNED_W = $clog2(WIN_SLOTS + 1);

  // RESET AND STROBE COPIES
  // Each part gets its own reset copy, so that every part buffers its own reset net.
  logic rst_n;
  logic slot_start;
  logic pass_start;
  logic pass_done;
  logic csyn_done;

  assign rst_n = i_rst_n[WIN_RST_TOP];
  assign slot_start = i_blk_start[BLK_START_SLOT];
  assign pass_start = i_blk_start[BLK_START_PASS];
  assign pass_done = i_blk_done[BLK_DONE_PASS];
  assign csyn_done = i_blk_done[BLK_DONE_CSYN];

  // BLOCK INDICES
  // Index i lives in slot i mod 7. Each slot remembers whether its index holds a block and
  // whether the set of that index is valid.
  slot_t next_slot_r;  // slot of the next index
  logic next_par_r;
  logic [ASSIGNED_W-1:0] assigned_r;  // indices assigned so far, saturating
  slot_t fill_slot_r;
  logic fill_par_r;
  logic [(1<<SLOT_W)-1:0] present_r;  // slot 7 is never used
  logic [(1<<SLOT_W)-1:0] set_ok_r;
  logic stream_idle_r;
  slot_t csyn_slot_r;
  logic assign_absent;

  slot_t prev_slot;
  assign prev_slot = slot_step(next_slot_r, -1);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      next_slot_r <= '0;
      next_par_r <= 1'b0;
      assigned_r <= '0;
      fill_slot_r <= '0;
      fill_par_r <= 1'b0;
      present_r <= '0;
      set_ok_r <= '0;
      stream_idle_r <= 1'b1;
      csyn_slot_r <= '0;
    end else begin
      if (csyn_done) csyn_slot_r <= slot_step(fill_slot_r, 1);
      if (slot_start || assign_absent) begin
        next_slot_r <= slot_step(next_slot_r, 1);
        next_par_r  <= !next_par_r;
        if (assigned_r != ASSIGNED_W'(WIN_SLOTS)) assigned_r <= assigned_r + 1'b1;
        present_r[next_slot_r] <= slot_start;
        set_ok_r[next_slot_r] <= slot_start && !i_blk_info.sos && !i_blk_info.start_flag
            && assigned_r != '0 && present_r[prev_slot];
      end
      if (slot_start) begin
        fill_slot_r <= next_slot_r;
        fill_par_r <= next_par_r;
        stream_idle_r <= 1'b0;
      end else if (i_eos) begin
        stream_idle_r <= 1'b1;
      end
    end
  end

  // Column groups start in the cycle of the done of the block they belong to.
  slot_t csyn_slot;
  assign csyn_slot = csyn_done ? slot_step(fill_slot_r, 1) : csyn_slot_r;

  // PASS LAUNCH
  // A present block's pass starts two cycles after its done. While no stream is active, a
  // pass with an absent newest index keeps the held blocks moving out.
  logic busy;
  logic [TAU_W-1:0] tau;
  logic done_pending_r;
  slot_t done_slot_r;
  logic done_par_r;
  logic [ASSIGNED_W-1:0] done_assigned_r;
  logic [SPACE_W-1:0] since_start_r;
  logic launch;
  logic launch_absent;
  logic spacing_ok;
  logic held;

  assign spacing_ok = since_start_r >= SPACE_W'(PASS_SPACING - 1);

  always_comb begin
    held = 1'b0;
    for (int d = 1; d <= PASS_SETS; d++) begin
      if (assigned_r >= ASSIGNED_W'(d) && present_r[slot_step(next_slot_r, -d)]) held = 1'b1;
    end
  end

  assign launch_absent = stream_idle_r && !done_pending_r && !pass_start && !busy
      && spacing_ok && held;
  assign assign_absent = launch_absent;
  assign launch = (done_pending_r && spacing_ok) || launch_absent;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      done_pending_r <= 1'b0;
      since_start_r  <= SPACE_W'(PASS_SPACING);
    end else begin
      if (pass_done) begin
        done_pending_r <= 1'b1;
        done_slot_r <= fill_slot_r;
        done_par_r <= fill_par_r;
        done_assigned_r <= assigned_r;
      end else if (launch) begin
        done_pending_r <= 1'b0;
      end
      if (launch) since_start_r <= '0;
      else if (since_start_r != SPACE_W'(PASS_SPACING)) since_start_r <= since_start_r + 1'b1;
    end
  end

  // PASS CONTEXT
  logic pass_has_drain_r;  // index j - 4 exists
  slot_t [PASS_SETS+1:0] slot_tab_r;  // slots of j-4 .. j+1
  slot_t launch_slot;
  logic launch_par;
  logic launch_has_drain;
  logic [PASS_SETS-1:0] launch_set_valid;

  // Only a launch reads the context, and a launch is absent exactly when no done is pending,
  // so the pending bit alone picks the case and the busy state stays out of the select.
  always_comb begin
    if (!done_pending_r) begin
      launch_slot = next_slot_r;
      launch_par = next_par_r;
      launch_has_drain = assigned_r >= ASSIGNED_W'(PASS_SETS);
    end else begin
      launch_slot = done_slot_r;
      launch_par = done_par_r;
      launch_has_drain = done_assigned_r > ASSIGNED_W'(PASS_SETS);
    end
    for (int o = 0; o < PASS_SETS; o++) begin
      launch_set_valid[o] = set_ok_r[slot_step(launch_slot, o-3)];
    end
    if (!done_pending_r) launch_set_valid[PASS_SETS-1] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      pass_has_drain_r <= launch_has_drain;
      for (int o = 0; o < PASS_SETS + 2; o++) slot_tab_r[o] <= slot_step(launch_slot, o - 4);
    end
  end

  // SCHEDULE
  issue_t [DEC_LANES-1:0][LANE_CODES-1:0] issue;
  logic stripe_valid;
  stripe_t stripe;
  logic [LANE_CODES-1:0] ret_stale;
  code_t [LANE_CODES-1:0] ret_code;
  logic [Q_W-1:0] q_last;

  bfec_sc_win_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n[WIN_RST_SCHED]),
      .i_start       (launch),
      .i_jpar        (launch_par),
      .i_set_valid   (launch_set_valid),
      .i_ret_stale   (ret_stale),
      .i_ret_code    (ret_code),
      .o_busy        (busy),
      .o_tau         (tau),
      .o_issue       (issue),
      .o_q_last      (q_last),
      .o_stripe_valid(stripe_valid),
      .o_stripe      (stripe),
      .o_unreplayed  (o_ev_unreplayed)
  );

  // SYNDROME STORE
  logic [DEC_LANES-1:0][LANE_CODES-1:0] rd_valid;
  slot_t [DEC_LANES-1:0][LANE_CODES-1:0] rd_slot;
  code_t [DEC_LANES-1:0][LANE_CODES-1:0] rd_code;
  logic [DECODERS-1:0] dec_in_valid;
  syn_t [DECODERS-1:0] dec_in_syn;
  dq_entry_t [BANKS-1:0] dq_wr;
  logic row_held;
  logic dr_syn_rd;
  slot_t dr_syn_slot;
  logic [ROW_W-2:0] dr_syn_pair;
  syn_t [ROWS_PER_CYCLE-1:0] dr_syn;

  always_comb begin
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int m = 0; m < LANE_CODES; m++) begin
        rd_valid[l][m] = issue[l][m].valid;
        rd_slot[l][m]  = slot_tab_r[issue[l][m].ofs+1];
        rd_code[l][m]  = issue[l][m].code;
      end
    end
  end

  bfec_sc_win_syn u_syn (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n[WIN_RST_SYN]),
      .i_rd_valid  (rd_valid),
      .i_rd_slot   (rd_slot),
      .i_rd_code   (rd_code),
      .o_dec_valid (dec_in_valid),
      .o_dec_syn   (dec_in_syn),
      .i_dq_wr     (dq_wr),
      .i_csyn_valid(i_csyn_valid),
      .i_csyn      (i_csyn),
      .i_csyn_slot (csyn_slot),
      .i_rsyn_valid(i_rsyn_valid),
      .i_rsyn      (i_rsyn),
      .i_rsyn_slot (fill_slot_r),
      .o_row_held  (row_held),
      .i_dr_valid  (dr_syn_rd),
      .i_dr_slot   (dr_syn_slot),
      .i_dr_pair   (dr_syn_pair),
      .o_dr_syn    (dr_syn)
  );

  // COMPONENT DECODERS
  logic [DECODERS-1:0] dec_out_valid;
  bch_loc_t [DECODERS-1:0] dec_out_loc;
  syn_t [DECODERS-1:0] dec_syn_dly[BCH_LOC_LAT];

  for (genvar d = 0; d < DECODERS; d++) begin : g_dec
    bfec_bch_dec u_dec (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n[WIN_RST_DEC+d]),
        .i_valid(dec_in_valid[d]),
        .i_syn  (dec_in_syn[d]),
        .o_valid(dec_out_valid[d]),
        .o_loc  (dec_out_loc[d])
    );
  end

  // The syndrome each decode read rides alongside the decoder; it becomes the own delta.
  always_ff @(posedge i_clk) begin
    dec_syn_dly[0] <= dec_in_syn;
    for (int s = 1; s < BCH_LOC_LAT; s++) dec_syn_dly[s] <= dec_syn_dly[s-1];
  end

  // STRIPE RECORDS
  logic [DEC_LANES-1:0][BANKS-1:0][TILE_BITS-1:0] rel_row;
  logic [DEC_LANES-1:0][BANKS-1:0][TILE_BITS-1:0] rel_col;
  feed_t [DEC_LANES-1:0][LANE_CODES-1:0] feed;
  logic [DEC_LANES-1:0][LANE_CODES-1:0] commit;
  logic rel_rd;
  stripe_lanes_t rel_lanes;
  logic rmw_rd;
  logic rmw_wr;
  logic [WIN_SLOTS-1:0][DEC_LANES-1:0][SIDES-1:0] rmw_hit;
  logic [TILE_W-1:0] rmw_s;
  flip_code_t [DEC_LANES-1:0][STRIPE_CODES-1:0] rmw_codes;

  bfec_sc_win_rec u_rec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n[WIN_RST_REC]),
      .i_busy        (busy),
      .i_tau         (tau),
      .i_q_last      (q_last),
      .i_slot_tab    (slot_tab_r),
      .i_stripe_valid(stripe_valid),
      .i_stripe      (stripe),
      .i_dec_valid   (dec_out_valid),
      .i_dec_loc     (dec_out_loc),
      .i_dec_syn     (dec_syn_dly[BCH_LOC_LAT-1]),
      .i_rel_row     (rel_row),
      .i_rel_col     (rel_col),
      .o_feed        (feed),
      .i_commit      (commit),
      .o_rel_rd      (rel_rd),
      .o_rel_lanes   (rel_lanes),
      .o_rmw_rd      (rmw_rd),
      .o_rmw_wr      (rmw_wr),
      .o_rmw_hit     (rmw_hit),
      .o_rmw_s       (rmw_s),
      .o_rmw_codes   (rmw_codes)
  );

  // COMMIT STAGES AND TRACKER
  ofs_t [DECODERS-1:0] query_ofs;
  code_t [DECODERS-1:0] query_code;
  logic [DECODERS-1:0] query_bit;
  logic [BANKS-1:0][DQ_CNT_W-1:0] dq_count;
  logic [BANKS-1:0][DQ_CNT_W-1:0] dq_count_next;
  delta_t [CROSS_DELTAS-1:0] mark;
  dq_entry_t [BANKS-1:0][DEC_LANES+DQ_CROSS-1:0] push;
  issue_t [DECODERS-1:0] issue_flat;
  logic [DECODERS-1:0] queued;
  slot_t [DECODERS-1:0] issue_slot;
  code_t [DECODERS-1:0] issue_code;

  bfec_sc_win_commit u_commit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n[WIN_RST_COMMIT]),
      .i_slot_tab  (slot_tab_r),
      .i_feed      (feed),
      .o_query_ofs (query_ofs),
      .o_query_code(query_code),
      .i_query_bit (query_bit),
      .i_dq_count_next(dq_count_next),
      .o_commit    (commit),
      .o_ret_stale (ret_stale),
      .o_ret_code  (ret_code),
      .o_mark      (mark),
      .o_push      (push),
      .o_ev_flips  (o_ev_flips),
      .o_ev_veto   (o_ev_veto),
      .o_ev_stale  (o_ev_stale),
      .o_ev_refused(o_ev_refused)
  );

  always_comb begin
    for (int d = 0; d < DECODERS; d++) begin
      issue_flat[d] = issue[d/LANE_CODES][d%LANE_CODES];
      issue_slot[d] = rd_slot[d/LANE_CODES][d%LANE_CODES];
      issue_code[d] = rd_code[d/LANE_CODES][d%LANE_CODES];
    end
  end

  bfec_sc_win_track u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n[WIN_RST_TRACK]),
      .i_set_slot  (slot_tab_r[PASS_SETS:1]),
      .i_issue     (issue_flat),
      .i_queued    (queued),
      .i_mark      (mark),
      .i_query_ofs (query_ofs),
      .i_query_code(query_code),
      .o_query_bit (query_bit)
  );

  bfec_sc_win_dq u_dq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n[WIN_RST_DQ]),
      .i_push       (push),
      .o_wr         (dq_wr),
      .o_count      (dq_count),
      .o_count_next (dq_count_next),
      .i_query_valid(rd_valid),
      .i_query_slot (issue_slot),
      .i_query_code (issue_code),
      .o_query_hit  (queued)
  );

  // BLOCK MEMORY
  lane_access_t [DEC_LANES-1:0] rel_lane;
  logic dr_mem_rd;
  slot_t dr_mem_slot;
  logic [TILE_W-1:0] dr_mem_row;
  logic [BANKS-1:0][TILE_BITS-1:0] dr_tiles;

  // Lane fields are held at zero while their strobe is low. The record registers behind them
  // are not reset, and the memory builds its macro enables from these fields.
  always_comb begin
    for (int l = 0; l < DEC_LANES; l++) begin
      rel_lane[l] = '0;
      if (rel_rd) begin
        rel_lane[l].active = rel_lanes.active[l];
        rel_lane[l].row_slot = slot_tab_r[rel_lanes.ofs[l]+1];
        rel_lane[l].col_slot = slot_tab_r[rel_lanes.ofs[l]];
        rel_lane[l].s = rel_lanes.s;
      end
    end
  end

  bfec_sc_win_mem u_mem (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n[WIN_RST_MEM]),
      .i_fill_valid(i_tile_valid),
      .i_fill      (i_tile),
      .i_fill_slot (fill_slot_r),
      .i_rel_rd    (rel_rd),
      .i_rel_lane  (rel_lane),
      .o_rel_row   (rel_row),
      .o_rel_col   (rel_col),
      .i_rmw_rd    (rmw_rd),
      .i_rmw_wr    (rmw_wr),
      .i_rmw_hit   (rmw_hit),
      .i_rmw_s     (rmw_s),
      .i_rmw_codes (rmw_codes),
      .i_dr_rd     (dr_mem_rd),
      .i_dr_slot   (dr_mem_slot),
      .i_dr_row    (dr_mem_row),
      .o_dr_tiles  (dr_tiles)
  );

  // DRAIN
  // Block j - 4 is final once pass j is over; its drain starts at a fixed cycle of pass j so
  // that drains follow each other without a gap at full rate.
  logic  drain_start;
  slot_t drain_slot;

  assign drain_start = since_start_r == SPACE_W'(DRAIN_START - 1) && pass_has_drain_r;
  assign drain_slot  = slot_tab_r[0];

  bfec_sc_win_drain u_drain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n[WIN_RST_DRAIN]),
      .i_start      (drain_start),
      .i_present    (present_r[drain_slot]),
      .i_chk_skip   (!set_ok_r[drain_slot]),
      .i_slot       (drain_slot),
      .o_mem_rd     (dr_mem_rd),
      .o_mem_slot   (dr_mem_slot),
      .o_mem_row    (dr_mem_row),
      .i_mem_tiles  (dr_tiles),
      .o_syn_rd     (dr_syn_rd),
      .o_syn_slot   (dr_syn_slot),
      .o_syn_pair   (dr_syn_pair),
      .i_syn        (dr_syn),
      .o_drain_valid(o_drain_valid),
      .o_drain      (o_drain)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset copies are compared in every cycle but the first, in reset or not, so a copy
  // that enters or leaves reset alone is caught whichever copy it is. The first cycle is left
  // out because the copy registers of the sending unit start from any value.
  a_reset_copies_in_step :
  assert property (@(posedge i_clk) 1'b1 |=> i_rst_n == '0 || i_rst_n == '1)
  else $error("reset copies differ");

  a_strobe_copies_in_step :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (i_blk_start == '0 || i_blk_start == '1) && (i_blk_done == '0 || i_blk_done == '1))
  else $error("block strobe copies differ");

  logic [BANKS-1:0] dq_busy;
  always_comb begin
    for (int b = 0; b < BANKS; b++) dq_busy[b] = dq_count[b] != '0;
  end

  a_launch_queues_empty :
  assert property (@(posedge i_clk) disable iff (!rst_n) launch |-> dq_busy == '0)
  else $error("pass launched with deltas still queued");

  a_launch_rows_in :
  assert property (@(posedge i_clk) disable iff (!rst_n) launch |-> !row_held)
  else $error("pass launched with a row syndrome still held");

  a_done_one_pending :
  assert property (@(posedge i_clk) disable iff (!rst_n) pass_done |-> !done_pending_r)
  else $error("block done while the previous block's pass waits");

  a_tile_in_block :
  assert property (@(posedge i_clk) disable iff (!rst_n) i_tile_valid |-> !stream_idle_r)
  else $error("tile outside a block");

  // An end of stream that arrives after the next stream's first block start would mark the
  // window idle while that block fills, so it must come between a done and the next start.
  logic block_open_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) block_open_r <= 1'b0;
    else if (slot_start) block_open_r <= 1'b1;
    else if (pass_done) block_open_r <= 1'b0;
  end

  a_eos_outside_block :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_eos |-> !slot_start && (!block_open_r || pass_done))
  else $error("end of stream inside a block");

  a_drain_slot_free :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (i_tile_valid && dr_mem_rd) |-> fill_slot_r != dr_mem_slot)
  else $error("tile written into the slot being drained");

  // A committing decode never has a delta still queued for its own code; if it had, the
  // decode read an out-of-date syndrome and should have been stale. The check reads
  // registers of the commit stages and the queues by name, so it is left out when either
  // part is simulated as a netlist.
`ifndef BFEC_COMMIT_DQ_NETLIST
  logic [DECODERS-1:0] commit_queued;
  always_comb begin
    for (int d = 0; d < DECODERS; d++) begin
      code_t code;
      slot_t slot;
      code = u_commit.p2_feed_r[d].code;
      slot = slot_tab_r[u_commit.p2_feed_r[d].ofs+1];
      commit_queued[d] = 1'b0;
      for (int e = 0; e < DQ_DEPTH; e++) begin
        if (u_dq.q_r[code[BANK_W-1:0]][e].valid && u_dq.q_r[code[BANK_W-1:0]][e].slot == slot
            && u_dq.q_r[code[BANK_W-1:0]][e].entry == code[CODE_W-1:BANK_W]) begin
          commit_queued[d] = 1'b1;
        end
      end
    end
  end

  a_commit_not_queued :
  assert property (@(posedge i_clk) disable iff (!rst_n) (commit & commit_queued) == '0)
  else $error("commit of a code with a delta still queued");
`endif
`endif

endmodule
