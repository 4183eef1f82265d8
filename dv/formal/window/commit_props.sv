// Commit stages, tracker and delta queues at a small size against one code of the syndrome store.
module commit_props
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
#(
    parameter int unsigned NLANES = 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input issue_t [   NLANES-1:0] i_issue,
    input feed_t  [   NLANES-1:0] i_result,       // decoder outcome; code, ofs and half unused
    input slot_t  [PASS_SETS+1:0] i_slot_tab,
    input logic                   i_jpar,
    input slot_t                  i_target_slot,
    input code_t                  i_target_code
);

  localparam int unsigned NBANKS = 2;
  localparam int unsigned CODES = 4;  // two entries in each of two banks
  localparam int unsigned NDEC = NLANES;
  localparam int unsigned NX = NDEC * SC_T;
  localparam int unsigned INPUTS = NLANES + DQ_CROSS;
  localparam int unsigned FEED_LAT = 1;  // issue to the first commit stage

  // DESIGN
  feed_t [NLANES-1:0][0:0] feed;
  ofs_t [NDEC-1:0] query_ofs;
  code_t [NDEC-1:0] query_code;
  logic [NDEC-1:0] query_bit;
  logic [NBANKS-1:0][DQ_CNT_W-1:0] dq_count;
  logic [NBANKS-1:0][DQ_CNT_W-1:0] dq_count_next;
  logic [NLANES-1:0][0:0] commit;
  logic ret_stale;
  code_t ret_code;
  delta_t [NX-1:0] mark;
  dq_entry_t [NBANKS-1:0][INPUTS-1:0] push;
  dq_entry_t [NBANKS-1:0] wr;
  logic [NDEC-1:0] queued;
  logic [NDEC-1:0] issue_valid;
  slot_t [NDEC-1:0] issue_slot;
  code_t [NDEC-1:0] issue_code;

  bfec_sc_win_commit #(
      .NBANKS(NBANKS),
      .NLANES(NLANES),
      .LCODES(1)
  ) u_commit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot_tab  (i_slot_tab),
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
      .o_ev_flips  (),
      .o_ev_veto   (),
      .o_ev_stale  (),
      .o_ev_refused()
  );

  bfec_sc_win_track #(
      .NDEC (NDEC),
      .NX   (NX),
      .CODES(CODES)
  ) u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_set_slot  (i_slot_tab[PASS_SETS:1]),
      .i_issue     (i_issue),
      .i_queued    (queued),
      .i_mark      (mark),
      .i_query_ofs (query_ofs),
      .i_query_code(query_code),
      .o_query_bit (query_bit)
  );

  bfec_sc_win_dq #(
      .NBANKS (NBANKS),
      .INPUTS (INPUTS),
      .QUERIES(NDEC)
  ) u_dq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (push),
      .o_wr         (wr),
      .o_count      (dq_count),
      .o_count_next (dq_count_next),
      .i_query_valid(issue_valid),
      .i_query_slot (issue_slot),
      .i_query_code (issue_code),
      .o_query_hit  (queued)
  );

  always_comb begin
    for (int d = 0; d < NDEC; d++) begin
      issue_valid[d] = i_issue[d].valid;
      issue_slot[d]  = i_slot_tab[i_issue[d].ofs+1];
      issue_code[d]  = i_issue[d].code;
    end
  end

  // STORE MODEL
  // One code, chosen freely, stands for every code. Its syndrome starts at zero and takes
  // only the queue writes; the value read by each issue rides along to its decision.
  logic target_bank;
  logic [ENTRY_W-1:0] target_entry;
  syn_t store_r;

  assign target_bank  = i_target_code[0];
  assign target_entry = ENTRY_W'(i_target_code >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) store_r <= '0;
    else if (wr[target_bank].valid && wr[target_bank].slot == i_target_slot
             && wr[target_bank].entry == target_entry)
      store_r <= store_r ^ wr[target_bank].value;
  end

  // ISSUE TO DECISION
  // The lanes stay on their own sets (lane 0 on offsets 0 and 1, lane 1 on 2 and 3), the half
  // follows the set as in a pass of parity i_jpar, and the decoder outcome is free.
  typedef struct packed {
    feed_t feed;
    logic  read_target;
    syn_t  read_value;
  } flight_t;

  flight_t [NDEC-1:0] flight_in;
  flight_t [FEED_LAT+2:0][NDEC-1:0] flight_r;  // [s] holds the issues of s + 1 cycles ago

  always_comb begin
    for (int d = 0; d < NDEC; d++) begin
      flight_in[d].feed = i_result[d];
      flight_in[d].feed.valid = i_issue[d].valid;
      flight_in[d].feed.cand = i_issue[d].valid && i_result[d].cand;
      flight_in[d].feed.vetoed = i_issue[d].valid && i_result[d].vetoed;
      flight_in[d].feed.ofs = i_issue[d].ofs;
      flight_in[d].feed.code = i_issue[d].code;
      flight_in[d].feed.half = i_issue[d].ofs[0] == i_jpar;
      flight_in[d].read_target = i_issue[d].valid && issue_slot[d] == i_target_slot
          && i_issue[d].code == i_target_code;
      flight_in[d].read_value = store_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r[0] <= flight_in;
      for (int s = 1; s <= FEED_LAT + 2; s++) flight_r[s] <= flight_r[s-1];
    end
  end

  always_comb begin
    for (int l = 0; l < NLANES; l++) feed[l][0] = flight_r[FEED_LAT-1][l].feed;
  end

  // STIMULUS LIMITS
  always_comb begin
    for (int d = 0; d < NDEC; d++) begin
      assume (i_issue[d].ofs[1] == 1'(d));
      assume (i_issue[d].code < code_t'(CODES));
      assume (!i_result[d].cand || i_result[d].count != '0);
      assume (!(i_result[d].cand && i_result[d].vetoed));
      for (int i = 0; i < SC_T; i++) assume (i_result[d].pos[i][CODE_W-1:0] < code_t'(CODES));
    end
    // One pass context: sets j-4 .. j+1 in slots 0 .. 5. The slots are only compared, so
    // fixing them loses nothing.
    for (int o = 0; o < PASS_SETS + 2; o++) assume (i_slot_tab[o] == slot_t'(o));
    assume (i_target_code < code_t'(CODES));
  end

  // The schedule issues a code again only in a later pass or as a replay, long after the
  // decision of its previous decode. Here a code waits until that decision is one cycle old.
  logic [NDEC-1:0] reissue;

  always_comb begin
    for (int d = 0; d < NDEC; d++) begin
      reissue[d] = 1'b0;
      for (int s = 0; s <= FEED_LAT + 2; s++) begin
        for (int d2 = 0; d2 < NDEC; d2++) begin
          if (i_issue[d].valid && flight_r[s][d2].feed.valid
              && i_slot_tab[flight_r[s][d2].feed.ofs+1] == issue_slot[d]
              && flight_r[s][d2].feed.code == i_issue[d].code) begin
            reissue[d] = 1'b1;
          end
        end
      end
      assume (!reissue[d]);
    end
  end

  logic first_r = 1'b1;
  slot_t [PASS_SETS+1:0] slot_tab_r;
  logic jpar_r;
  slot_t target_slot_r;
  code_t target_code_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    slot_tab_r <= i_slot_tab;
    jpar_r <= i_jpar;
    target_slot_r <= i_target_slot;
    target_code_r <= i_target_code;
  end

  always_comb begin
    if (first_r)
      assume (!i_rst_n);
      else begin
        assume (i_slot_tab == slot_tab_r);
        assume (i_jpar == jpar_r);
        assume (i_target_slot == target_slot_r);
        assume (i_target_code == target_code_r);
      end
  end

  // ACCEPTED DELTAS
  // Worked out here from the decided codes' own records, not from the commit stages' groups.
  flight_t [NDEC-1:0] decided;
  logic [NDEC-1:0] committed;
  syn_t [NDEC-1:0] to_target;  // deltas for the target of each committing decode
  syn_t shadow_r;
  syn_t accepted;

  assign decided = flight_r[FEED_LAT+1];

  always_comb begin
    accepted = '0;
    for (int d = 0; d < NDEC; d++) begin
      feed_t f;
      f = decided[d].feed;
      committed[d] = commit[d][0];
      to_target[d] = '0;
      if (i_slot_tab[f.ofs+1] == i_target_slot && f.code == i_target_code) to_target[d] ^= f.syn;
      for (int i = 0; i < SC_T; i++) begin
        logic row_part;
        row_part = f.pos[i][POS_SIDE_BIT];
        if (2'(i) < f.count && (row_part ? i_slot_tab[f.ofs+2] : i_slot_tab[f.ofs]) == i_target_slot
            && f.pos[i][CODE_W-1:0] == i_target_code) begin
          to_target[d] ^= cross_value(f.code, row_part);
        end
      end
      if (committed[d]) accepted ^= to_target[d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shadow_r <= '0;
    else shadow_r <= shadow_r ^ accepted;
  end

  // What is still on its way to the store: the queue entries, the queue input stage and this
  // cycle's queue inputs.
  syn_t pending;
  logic target_queued;

  always_comb begin
    pending = '0;
    target_queued = 1'b0;
    for (int e = 0; e < DQ_DEPTH; e++) begin
      if (u_dq.q_r[target_bank][e].valid && u_dq.q_r[target_bank][e].slot == i_target_slot
          && u_dq.q_r[target_bank][e].entry == target_entry) begin
        pending ^= u_dq.q_r[target_bank][e].value;
        target_queued = 1'b1;
      end
    end
    for (int i = 0; i < INPUTS; i++) begin
      if (u_dq.in_r[target_bank][i].valid && u_dq.in_r[target_bank][i].slot == i_target_slot
          && u_dq.in_r[target_bank][i].entry == target_entry) begin
        pending ^= u_dq.in_r[target_bank][i].value;
        target_queued = 1'b1;
      end
      if (push[target_bank][i].valid && push[target_bank][i].slot == i_target_slot
          && push[target_bank][i].entry == target_entry) begin
        pending ^= push[target_bank][i].value;
        target_queued = 1'b1;
      end
    end
  end

  // A committing decode of the target must have read every delta accepted before it: all of
  // the earlier decisions, and those of its own cycle that come first in the commit order.
  logic [NDEC-1:0] read_stale;

  always_comb begin
    for (int d = 0; d < NDEC; d++) begin
      syn_t seen;
      seen = shadow_r;
      for (int d2 = 0; d2 < NDEC; d2++) begin
        if (committed[d2] && (decided[d2].feed.half < decided[d].feed.half
            || (decided[d2].feed.half == decided[d].feed.half && d2 < d))) begin
          seen ^= to_target[d2];
        end
      end
      read_stale[d] = decided[d].read_target && committed[d] && decided[d].read_value[0] != seen[0];
    end
  end

  logic [NDEC-1:0] commit_queued;

  always_comb begin
    for (int d = 0; d < NDEC; d++) begin
      commit_queued[d] = decided[d].read_target && committed[d] && target_queued;
    end
  end

  // PROPERTIES
  // Values are compared on bit 0. The queues, groups and store move every bit of a value the
  // same way, and the solver drops the other 32 from the proof.
  logic store_agrees;
  assign store_agrees = (store_r[0] ^ pending[0]) == shadow_r[0];

  // The commit stages see only the look-ahead, so the count it gave must be the count now.
  logic [NBANKS-1:0][DQ_CNT_W-1:0] count_next_r;
  logic count_next_known_r = 1'b0;

  always_ff @(posedge i_clk) begin
    count_next_r <= dq_count_next;
    count_next_known_r <= i_rst_n;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      if (count_next_known_r) a_count_next : assert (dq_count == count_next_r);
      a_no_overflow : assert (u_dq.overflow == '0);
      a_no_lost_update : assert (store_agrees);
      a_commit_reads_current : assert (read_stale == '0);
      a_commit_not_queued : assert (commit_queued == '0);
    end
  end

endmodule
