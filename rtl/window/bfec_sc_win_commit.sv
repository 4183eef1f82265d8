// Commit stages of the staircase window: deltas, queue fit, stale rule and commit decision.
module bfec_sc_win_commit
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
#(
    parameter int unsigned NBANKS = BANKS,
    parameter int unsigned NLANES = DEC_LANES,
    parameter int unsigned LCODES = LANE_CODES,
    parameter int unsigned NDEC   = NLANES * LCODES,
    parameter int unsigned NX     = NDEC * SC_T
) (
    input logic i_clk,
    input logic i_rst_n,

    // slots of sets j-4 .. j+1, index = set offset + 1
    input slot_t [PASS_SETS+1:0] i_slot_tab,

    // codes issued LAT_FEED cycles ago
    input feed_t [NLANES-1:0][LCODES-1:0] i_feed,

    // stale bits from the tracker, for the codes in the second stage
    output ofs_t  [NDEC-1:0] o_query_ofs,
    output code_t [NDEC-1:0] o_query_code,
    input  logic  [NDEC-1:0] i_query_bit,

    // queue occupancy at the start of the next cycle
    input logic [NBANKS-1:0][DQ_CNT_W-1:0] i_dq_count_next,

    // decisions, one per code issued LAT_COMMIT cycles ago
    output logic [NLANES-1:0][LCODES-1:0] o_commit,
    output logic [LCODES-1:0] o_ret_stale,  // stale code of set j-3 in the second half
    output code_t [LCODES-1:0] o_ret_code,

    // crossing deltas of the decisions made last cycle
    output delta_t [NX-1:0] o_mark,

    // queue inputs, one cycle after the decisions
    output dq_entry_t [NBANKS-1:0][NLANES+DQ_CROSS-1:0] o_push,

    // events
    output logic [  $clog2(NX+1)-1:0] o_ev_flips,
    output logic [$clog2(NDEC+1)-1:0] o_ev_veto,
    output logic [$clog2(NDEC+1)-1:0] o_ev_stale,
    output logic [$clog2(NDEC+1)-1:0] o_ev_refused
);

  localparam int unsigned BSEL_W = $clog2(NBANKS);
  localparam int unsigned CNT3_W = 3;  // saturating group counts

  typedef struct packed {
    logic  valid;
    slot_t slot;
    code_t code;
  } target_t;

  // SATURATING COUNT
  typedef logic [DQ_DEPTH+1:0] at_least_t;  // bit t set when at least t bits are set
  typedef at_least_t [NDEC-1:0] at_least_dec_t;

  function automatic at_least_t at_least_merge(input at_least_t a, input at_least_t b);
    at_least_t sum;
    sum = '0;
    for (int i = 0; i <= DQ_DEPTH + 1; i++) begin
      for (int j = 0; i + j <= DQ_DEPTH + 1; j++) begin
        if (a[i] && b[j]) sum[i+j] = 1'b1;
      end
    end
    return sum;
  endfunction

  function automatic at_least_t at_least(input logic [NX-1:0] bits);
    at_least_t node[NX];
    for (int k = 0; k < NX; k++) node[k] = {(DQ_DEPTH + 1)'(bits[k]), 1'b1};
    for (int level = 0; level < $clog2(NX); level++) begin
      int unsigned width;
      width = (NX + (1 << level) - 1) >> level;
      for (int k = 0; 2 * k < width; k++) begin
        node[k] = 2 * k + 1 < width ? at_least_merge(node[2*k], node[2*k+1]) : node[2*k];
      end
    end
    return node[0];
  endfunction

  // Counts of decoders 0..d for every d, as a prefix tree.
  function automatic at_least_dec_t at_least_prefix(input at_least_dec_t step);
    at_least_dec_t sum;
    sum = step;
    for (int level = 0; (1 << level) < NDEC; level++) begin
      for (int d = 0; d < NDEC; d++) begin
        if ((d & (1 << level)) != 0) sum[d] = at_least_merge(sum[((d>>level)<<level)-1], sum[d]);
      end
    end
    return sum;
  endfunction

  // STAGE 1: TARGETS
  // The valid bits of the first two stages are reset, so that a decision in the first cycles
  // after reset never acts on what was in flight before it. The targets are compared with each
  // other before the register, which keeps the compares and the fan-out of the code bits out
  // of the group stage.
  target_t [NX-1:0] x_nxt;
  logic [NX-1:0][NX-1:0] same_bank_nxt;
  logic [NX-1:0][NX-1:0] same_target_nxt;

  always_comb begin
    for (int l = 0; l < NLANES; l++) begin
      for (int m = 0; m < LCODES; m++) begin
        for (int i = 0; i < SC_T; i++) begin
          x_nxt[SC_T*(LCODES*l+m)+i].valid = i_feed[l][m].cand && 2'(i) < i_feed[l][m].count;
          x_nxt[SC_T*(LCODES*l+m)+i].slot = i_feed[l][m].pos[i][POS_SIDE_BIT] ?
              i_slot_tab[i_feed[l][m].ofs+2] : i_slot_tab[i_feed[l][m].ofs];
          x_nxt[SC_T*(LCODES*l+m)+i].code = i_feed[l][m].pos[i][CODE_W-1:0];
        end
      end
    end
    same_bank_nxt   = '0;
    same_target_nxt = '0;
    for (int k = 0; k < NX; k++) begin
      for (int k2 = 0; k2 < k; k2++) begin
        same_bank_nxt[k2][k] = x_nxt[k2].code[BSEL_W-1:0] == x_nxt[k].code[BSEL_W-1:0];
        same_target_nxt[k2][k] = x_nxt[k2].valid && x_nxt[k].valid && x_nxt[k2].slot == x_nxt[k].slot
            && x_nxt[k2].code == x_nxt[k].code;
      end
    end
  end

  feed_t [NDEC-1:0] p1_feed_r;
  target_t [NX-1:0] p1_x_r;
  logic [NX-1:0] p1_row_part_r;
  logic [NX-1:0][NBANKS-1:0] p1_x_bank_r;  // valid target, one-hot bank
  logic [NDEC-1:0][NBANKS-1:0] p1_own_bank_r;  // candidate, one-hot bank of its own delta
  logic [NX-1:0][NX-1:0] p1_same_bank_r;  // [k2][k] for k2 < k
  logic [NX-1:0][NX-1:0] p1_same_target_r;  // [k2][k] for k2 < k, both valid

  always_ff @(posedge i_clk) begin
    p1_x_r <= x_nxt;
    p1_same_bank_r <= same_bank_nxt;
    p1_same_target_r <= same_target_nxt;
    for (int l = 0; l < NLANES; l++) begin
      for (int m = 0; m < LCODES; m++) begin
        feed_t f;
        f = i_feed[l][m];
        p1_feed_r[LCODES*l+m] <= f;
        for (int b = 0; b < NBANKS; b++) begin
          p1_own_bank_r[LCODES*l+m][b] <= f.cand && f.code[BSEL_W-1:0] == BSEL_W'(b);
        end
        for (int i = 0; i < SC_T; i++) begin
          p1_row_part_r[SC_T*(LCODES*l+m)+i] <= f.pos[i][POS_SIDE_BIT];
          for (int b = 0; b < NBANKS; b++) begin
            p1_x_bank_r[SC_T*(LCODES*l+m)+i][b] <= x_nxt[SC_T*(LCODES*l+m)+i].valid
                && x_nxt[SC_T*(LCODES*l+m)+i].code[BSEL_W-1:0] == BSEL_W'(b);
          end
        end
      end
    end
    if (!i_rst_n) begin
      for (int d = 0; d < NDEC; d++) begin
        p1_feed_r[d].valid  <= 1'b0;
        p1_feed_r[d].cand   <= 1'b0;
        p1_feed_r[d].vetoed <= 1'b0;
      end
      for (int k = 0; k < NX; k++) p1_x_r[k].valid <= 1'b0;
      p1_x_bank_r <= '0;
      p1_own_bank_r <= '0;
      p1_same_target_r <= '0;
    end
  end

  // STAGE 2: GROUPS PER BANK, ROOM NEEDED, VALUES, STALE BITS
  // Crossing deltas with the same target form one group led by the first of them. Taking the
  // codes in decoder order, pre_all counts the distinct targets (own deltas apart) that codes
  // 0..d put into each bank and pre_x the crossing ones; a bank takes at most DQ_CROSS
  // crossing groups a cycle, so one code with all its positions in one bank always fits an
  // empty queue.
  logic [NX-1:0][NX-1:0] same_bank;
  logic [NX-1:0][NX-1:0] same_target;  // both valid with one slot and code
  logic [NX-1:0] p2_leader;
  logic [NBANKS-1:0][NX-1:0] x_bank;
  logic [NBANKS-1:0][NX-1:0] leader_bank;
  logic [DQ_CROSS-1:0][NX-1:0] leader_rank;  // leader with g leaders of its bank before it
  logic [DQ_CROSS-1:0][NX-1:0] in_group;  // delta whose target's leader has rank g
  target_t [NBANKS-1:0][DQ_CROSS-1:0] p2_group;
  logic [NBANKS-1:0][NLANES-1:0][LCODES-1:0] p2_own_sel;  // code of the lane with its own delta in the bank
  logic [NDEC-1:0][NBANKS-1:0] p2_touch;
  logic [NDEC-1:0][NBANKS-1:0][DQ_DEPTH:0] p2_need;  // [r]: touches the bank and needs more than r
  logic [NDEC-1:0][NBANKS-1:0] p2_over_x;
  syn_t [NDEC-1:0][1:0] p2_h;  // [0] h(512 + r), [1] h(r)
  logic [NDEC-1:0] p2_mark_hit;

  always_comb begin
    for (int k = 0; k < NX; k++) begin
      same_target[k][k] = p1_x_r[k].valid;
      same_bank[k][k]   = 1'b1;
      for (int k2 = 0; k2 < k; k2++) begin
        same_bank[k2][k]   = p1_same_bank_r[k2][k];
        same_bank[k][k2]   = p1_same_bank_r[k2][k];
        same_target[k2][k] = p1_same_target_r[k2][k];
        same_target[k][k2] = p1_same_target_r[k2][k];
      end
    end

    for (int k = 0; k < NX; k++) begin
      p2_leader[k] = p1_x_r[k].valid;
      for (int k2 = 0; k2 < k; k2++) begin
        if (same_target[k2][k]) p2_leader[k] = 1'b0;
      end
    end

    for (int b = 0; b < NBANKS; b++) begin
      for (int k = 0; k < NX; k++) begin
        x_bank[b][k] = p1_x_bank_r[k][b];
        leader_bank[b][k] = p2_leader[k] && p1_x_bank_r[k][b];
      end
    end

    // Rank of each leader among the leaders of its bank, all in parallel.
    for (int k = 0; k < NX; k++) begin
      logic [NX-1:0] earlier;
      at_least_t ahead;
      earlier = '0;
      for (int k2 = 0; k2 < k; k2++) begin
        earlier[k2] = p2_leader[k2] && same_bank[k2][k];
      end
      ahead = at_least(earlier);
      for (int g = 0; g < DQ_CROSS; g++) begin
        leader_rank[g][k] = p2_leader[k] && ahead[g] && !ahead[g+1];
      end
    end

    // A delta joins group g of its bank when the leader of its target has rank g. Going
    // through the target compares of the leaders, instead of comparing every delta with the
    // selected group, keeps the group select off this path. The bank is added where the
    // member bits are used, a stage later.
    for (int g = 0; g < DQ_CROSS; g++) begin
      for (int k = 0; k < NX; k++) begin
        in_group[g][k] = 1'b0;
        for (int j = 0; j <= k; j++) begin
          if (leader_rank[g][j] && same_target[j][k]) in_group[g][k] = 1'b1;
        end
      end
    end

    p2_group = '0;
    for (int b = 0; b < NBANKS; b++) begin
      for (int g = 0; g < DQ_CROSS; g++) begin
        for (int k = 0; k < NX; k++) begin
          if (leader_bank[b][k] && leader_rank[g][k]) begin
            p2_group[b][g].valid |= 1'b1;
            p2_group[b][g].slot |= p1_x_r[k].slot;
            p2_group[b][g].code |= p1_x_r[k].code;
          end
        end
      end
    end

    for (int b = 0; b < NBANKS; b++) begin
      for (int l = 0; l < NLANES; l++) begin
        for (int m = 0; m < LCODES; m++) begin
          p2_own_sel[b][l][m] = p1_own_bank_r[LCODES*l+m][b];
        end
      end
    end

    // Room needed by codes 0..d: each code's crossing leaders and own delta in the bank,
    // summed over the codes by the prefix tree.
    for (int b = 0; b < NBANKS; b++) begin
      at_least_dec_t pre_x;
      at_least_dec_t pre_all;
      for (int d = 0; d < NDEC; d++) begin
        pre_x[d] = at_least_t'(1);
        for (int i = 0; i < SC_T; i++) begin
          pre_x[d] = at_least_merge(pre_x[d], {(DQ_DEPTH + 1)'(leader_bank[b][SC_T*d+i]), 1'b1});
        end
        pre_all[d] = at_least_merge(pre_x[d], {(DQ_DEPTH + 1)'(p1_own_bank_r[d][b]), 1'b1});
        p2_touch[d][b] = p1_own_bank_r[d][b] || x_bank[b][SC_T*d+:SC_T] != '0;
      end
      pre_x   = at_least_prefix(pre_x);
      pre_all = at_least_prefix(pre_all);

      // The decision compares the need with the room as a thermometer, one bit per room value.
      for (int d = 0; d < NDEC; d++) begin
        for (int r = 0; r <= DQ_DEPTH; r++) p2_need[d][b][r] = p2_touch[d][b] && pre_all[d][r+1];
        p2_over_x[d][b] = p2_touch[d][b] && pre_x[d][DQ_CROSS+1];
      end
    end

    for (int d = 0; d < NDEC; d++) begin
      p2_h[d][0] = cross_value(p1_feed_r[d].code, 1'b0);
      p2_h[d][1] = cross_value(p1_feed_r[d].code, 1'b1);
      o_query_ofs[d] = p1_feed_r[d].ofs;
      o_query_code[d] = p1_feed_r[d].code;
      p2_mark_hit[d] = 1'b0;
      for (int k = 0; k < NX; k++) begin
        if (o_mark[k].valid && o_mark[k].slot == i_slot_tab[p1_feed_r[d].ofs+1]
            && o_mark[k].code == p1_feed_r[d].code) begin
          p2_mark_hit[d] = 1'b1;
        end
      end
    end
  end

  feed_t [NDEC-1:0] p2_feed_r;
  target_t [NX-1:0] p2_x_r;
  syn_t [NX-1:0] p2_value_r;
  target_t [NBANKS-1:0][DQ_CROSS-1:0] p2_group_r;
  logic [DQ_CROSS-1:0][NX-1:0] p2_in_group_r;
  logic [NX-1:0][NBANKS-1:0] p2_x_bank_r;
  logic [NBANKS-1:0][NLANES-1:0][LCODES-1:0] p2_own_sel_r;
  logic [NDEC-1:0][NBANKS-1:0][DQ_DEPTH:0] p2_need_r;
  logic [NDEC-1:0][NBANKS-1:0] p2_over_x_r;
  logic [NDEC-1:0] p2_stale_r;
  logic [NDEC-1:0][NX-1:0] p2_mark_code_r;  // [d][k]: code of d is the target of the next mark k
  logic [NDEC-1:0][NX-1:0] p2_cross_code_r;  // [d][k]: code of d is the target of delta k

  always_ff @(posedge i_clk) begin
    p2_feed_r <= p1_feed_r;
    p2_x_r <= p1_x_r;
    p2_group_r <= p2_group;
    p2_in_group_r <= in_group;
    p2_x_bank_r <= p1_x_bank_r;
    p2_own_sel_r <= p2_own_sel;
    p2_need_r <= p2_need;
    p2_over_x_r <= p2_over_x;
    for (int k = 0; k < NX; k++) p2_value_r[k] <= p2_h[k/SC_T][p1_row_part_r[k]];
    for (int d = 0; d < NDEC; d++) p2_stale_r[d] <= i_query_bit[d] || p2_mark_hit[d];
    // The code halves of the decision's compares only move from one register to the next, so
    // they are made a cycle early. The slot halves use the slot table of the decision cycle.
    for (int d = 0; d < NDEC; d++) begin
      for (int k = 0; k < NX; k++) begin
        p2_mark_code_r[d][k]  <= p2_x_r[k].code == p1_feed_r[d].code;
        p2_cross_code_r[d][k] <= p1_x_r[k].code == p1_feed_r[d].code;
      end
    end
    if (!i_rst_n) begin
      for (int d = 0; d < NDEC; d++) begin
        p2_feed_r[d].valid  <= 1'b0;
        p2_feed_r[d].cand   <= 1'b0;
        p2_feed_r[d].vetoed <= 1'b0;
      end
      for (int k = 0; k < NX; k++) p2_x_r[k].valid <= 1'b0;
    end
  end

  // QUEUE COUNT
  // The queues hand over the count one cycle early, and it is registered here one-hot, so the
  // decision starts from a local register and not from the queues' count decode. After reset
  // the queues are empty.
  logic [NBANKS-1:0][DQ_DEPTH:0] count_is_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NBANKS; b++) count_is_r[b] <= (DQ_DEPTH + 1)'(1);
    end else begin
      for (int b = 0; b < NBANKS; b++) begin
        for (int n = 0; n <= DQ_DEPTH; n++) begin
          count_is_r[b][n] <= n == DQ_DEPTH ? i_dq_count_next[b] >= DQ_CNT_W'(n)
              : i_dq_count_next[b] == DQ_CNT_W'(n);
        end
      end
    end
  end

  // STAGE 3: DECISION
  // Room in a bank is what is left when this decision's inputs merge, two cycles from now. The
  // queue loses its head at the end of each of these cycles if it has one, and the inputs of
  // the last two decisions merge first, each counted as a new entry. The room is worked out
  // for every count a queue can start the cycle with, and the step with the inputs of decision
  // c - 2 is taken a cycle ahead, so the count only picks one of the ready answers.
  logic [NBANKS-1:0][NLANES+DQ_CROSS-1:0] used;  // queue inputs this decision makes per bank
  logic [NBANKS-1:0][NLANES+DQ_CROSS:0] adding_r;  // one-hot count of the inputs of c - 1
  logic [NBANKS-1:0][DQ_DEPTH:0][DQ_DEPTH+1:1] ahead_nxt;  // [n][t]: the next merge leaves t or more
  logic [NBANKS-1:0][DQ_DEPTH:0][DQ_DEPTH+1:1] ahead_r;
  logic [NDEC-1:0][NBANKS-1:0][DQ_DEPTH:0] over_room;  // [n]: bank too full when it holds n
  logic [NDEC-1:0][NDEC-1:0] cross_hit;  // [d][d2]: a crossing delta of d2 targets the code of d
  logic [NX-1:0][PASS_SETS-1:0] mark_set;  // [k][o]: mark k lies in the slot of set j-3+o
  logic [NX-1:0][PASS_SETS-1:0] x_set;
  logic [NDEC-1:0] refused;
  logic [NDEC-1:0] stale_own;
  logic [NDEC-1:0] stale;
  logic [NDEC-1:0] commit_first;
  logic [NDEC-1:0] commit;
  logic [NX-1:0] x_commit;

  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      for (int n = 0; n <= DQ_DEPTH; n++) begin
        logic [  CNT3_W+1:0] held;
        logic [DQ_DEPTH+1:1] reach;  // [t]: at least t entries held ahead or added
        held = (CNT3_W + 2)'(n);
        for (int a = 0; a <= NLANES + DQ_CROSS; a++) begin
          if (adding_r[b][a]) held = (held == '0 ? held : held - 1'b1) + (CNT3_W + 2)'(a);
        end
        held = held == '0 ? held : held - 1'b1;
        for (int t = 1; t <= DQ_DEPTH + 1; t++) ahead_nxt[b][n][t] = held >= (CNT3_W + 2)'(t);

        // With s the entries held ahead plus the inputs of c - 1, the room is at least k when
        // s <= DQ_DEPTH + 1 - k, so the room is compared with the need as thermometers, and
        // the one-hot count of c - 1 only picks a shifted copy of the entries held ahead.
        for (int t = 1; t <= DQ_DEPTH + 1; t++) begin
          reach[t] = 1'b0;
          for (int a = 0; a <= NLANES + DQ_CROSS; a++) begin
            if (adding_r[b][a] && (t <= a || ahead_r[b][n][t-a])) reach[t] = 1'b1;
          end
        end
        for (int d = 0; d < NDEC; d++) begin
          // The room never exceeds DQ_DEPTH, so a need above it is refused whatever is held.
          over_room[d][b][n] = p2_need_r[d][b][DQ_DEPTH];
          for (int r = 0; r < DQ_DEPTH; r++) begin
            if (p2_need_r[d][b][r] && reach[DQ_DEPTH+1-r]) over_room[d][b][n] = 1'b1;
          end
        end
      end
    end

    // The slots of the marks and of this decision's targets are compared with every set of the
    // pass, so the set offset of a code only selects a result and never drives a slot mux.
    for (int k = 0; k < NX; k++) begin
      for (int o = 0; o < PASS_SETS; o++) begin
        mark_set[k][o] = o_mark[k].slot == i_slot_tab[o+1];
        x_set[k][o] = p2_x_r[k].slot == i_slot_tab[o+1];
      end
    end

    for (int d = 0; d < NDEC; d++) begin
      refused[d] = 1'b0;
      for (int b = 0; b < NBANKS; b++) begin
        if (p2_over_x_r[d][b] || (count_is_r[b] & over_room[d][b]) != '0) begin
          refused[d] = p2_feed_r[d].cand;
        end
      end
      stale_own[d] = p2_feed_r[d].valid && p2_stale_r[d];
      for (int k = 0; k < NX; k++) begin
        if (o_mark[k].valid && mark_set[k][p2_feed_r[d].ofs] && p2_mark_code_r[d][k]) begin
          stale_own[d] = p2_feed_r[d].valid;
        end
      end
      for (int d2 = 0; d2 < NDEC; d2++) begin
        cross_hit[d][d2] = 1'b0;
        for (int i = 0; i < SC_T; i++) begin
          if (p2_x_r[SC_T*d2+i].valid && x_set[SC_T*d2+i][p2_feed_r[d].ofs]
              && p2_cross_code_r[d][SC_T*d2+i]) begin
            cross_hit[d][d2] = 1'b1;
          end
        end
      end
    end

    // First-half commits come first; their deltas stale second-half codes of the same cycle.
    for (int d = 0; d < NDEC; d++) begin
      commit_first[d] = !p2_feed_r[d].half && p2_feed_r[d].cand && !stale_own[d] && !refused[d];
    end
    for (int d = 0; d < NDEC; d++) begin
      stale[d] = stale_own[d]
          || (p2_feed_r[d].valid && p2_feed_r[d].half && (cross_hit[d] & commit_first) != '0);
      commit[d] = p2_feed_r[d].cand && !stale[d] && !refused[d];
    end

    for (int k = 0; k < NX; k++) x_commit[k] = p2_x_r[k].valid && commit[k/SC_T];
  end

  // Inputs that these decisions add to each bank, before merging. Member bits are only set for
  // valid deltas, so a group is used when a decoder with a member commits.
  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      for (int l = 0; l < NLANES; l++)
      used[b][l] = |(p2_own_sel_r[b][l] & commit[LCODES*l+:LCODES]);
      for (int g = 0; g < DQ_CROSS; g++) begin
        logic [NDEC-1:0] member_dec;
        for (int d = 0; d < NDEC; d++) begin
          member_dec[d] = 1'b0;
          for (int i = 0; i < SC_T; i++) begin
            member_dec[d] |= p2_x_bank_r[SC_T*d+i][b] && p2_in_group_r[g][SC_T*d+i];
          end
        end
        used[b][NLANES+g] = |(member_dec & commit);
      end
    end
  end

  // After reset no inputs are in flight, so a queue keeps its count less the head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NBANKS; b++) begin
        adding_r[b] <= (NLANES + DQ_CROSS + 1)'(1);
        for (int n = 0; n <= DQ_DEPTH; n++) begin
          for (int t = 1; t <= DQ_DEPTH + 1; t++) ahead_r[b][n][t] <= n - 2 >= t;
        end
      end
    end else begin
      for (int b = 0; b < NBANKS; b++) begin
        for (int a = 0; a <= NLANES + DQ_CROSS; a++) adding_r[b][a] <= $countones(used[b]) == a;
      end
      ahead_r <= ahead_nxt;
    end
  end

  assign o_commit = commit;

  always_comb begin
    for (int m = 0; m < LCODES; m++) begin
      o_ret_stale[m] = stale[m] && p2_feed_r[m].half && p2_feed_r[m].ofs == '0;
      o_ret_code[m]  = p2_feed_r[m].code;
    end
  end

  // EVENTS
  // A committing decode flips every position it found, so the flips are summed from the
  // position counts, ten small words, rather than counted over all crossing deltas.
  logic [NDEC-1:0] vetoed;
  logic [$bits(o_ev_flips)-1:0] flips;

  always_comb begin
    flips = '0;
    for (int d = 0; d < NDEC; d++) begin
      vetoed[d] = p2_feed_r[d].valid && p2_feed_r[d].vetoed;
      if (commit[d]) flips += $bits(flips)'(p2_feed_r[d].count);
    end
  end

  // The decision in the cycle after a reset has every valid and candidate bit clear, so its
  // events are zero. The event registers are held at zero for that cycle as well, because in a
  // four-state run of the netlist the unknown stage registers without reset still reach them.
  logic after_rst_r;

  always_ff @(posedge i_clk) after_rst_r <= !i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || after_rst_r) begin
      o_ev_flips <= '0;
      o_ev_veto <= '0;
      o_ev_stale <= '0;
      o_ev_refused <= '0;
    end else begin
      o_ev_flips <= flips;
      o_ev_stale <= $bits(o_ev_stale)'($countones(stale));
      o_ev_veto <= $bits(o_ev_veto)'($countones(vetoed & ~stale));
      o_ev_refused <= $bits(o_ev_refused)'($countones(refused & ~stale));
    end
  end

  // STAGE 4: QUEUE INPUTS AND MARKS
  // Everything a queue input needs except the commit bits is registered here, so the inputs
  // of the next cycle are one AND-OR or XOR level of the commit bits deep.
  logic [DQ_CROSS-1:0][NX-1:0] u_in_group_r;
  logic [NX-1:0][NBANKS-1:0] u_x_bank_r;
  target_t [NBANKS-1:0][DQ_CROSS-1:0] u_group_r;
  logic [NX-1:0] u_x_commit_r;
  syn_t [NX-1:0] u_value_r;
  logic [NBANKS-1:0][NLANES-1:0][LCODES-1:0] u_own_sel_r;
  slot_t [NDEC-1:0] u_slot_r;
  feed_t [NDEC-1:0] u_feed_r;
  logic [NDEC-1:0] u_commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u_x_commit_r <= '0;
      u_commit_r   <= '0;
    end else begin
      u_x_commit_r <= x_commit;
      u_commit_r   <= commit;
    end
  end

  always_ff @(posedge i_clk) begin
    u_in_group_r <= p2_in_group_r;
    u_x_bank_r <= p2_x_bank_r;
    u_group_r <= p2_group_r;
    u_value_r <= p2_value_r;
    u_own_sel_r <= p2_own_sel_r;
    u_feed_r <= p2_feed_r;
    for (int d = 0; d < NDEC; d++) u_slot_r[d] <= i_slot_tab[p2_feed_r[d].ofs+1];
    for (int k = 0; k < NX; k++) begin
      o_mark[k].valid <= i_rst_n && x_commit[k];
      o_mark[k].slot  <= p2_x_r[k].slot;
      o_mark[k].code  <= p2_x_r[k].code;
      o_mark[k].value <= '0;
    end
  end

  always_comb begin
    o_push = '0;
    for (int b = 0; b < NBANKS; b++) begin
      for (int l = 0; l < NLANES; l++) begin
        for (int m = 0; m < LCODES; m++) begin
          if (u_own_sel_r[b][l][m] && u_commit_r[LCODES*l+m]) begin
            o_push[b][l].valid = 1'b1;
            o_push[b][l].slot |= u_slot_r[LCODES*l+m];
            o_push[b][l].entry |= ENTRY_W'(u_feed_r[LCODES*l+m].code >> BSEL_W);
            o_push[b][l].value |= u_feed_r[LCODES*l+m].syn;
          end
        end
      end
      for (int g = 0; g < DQ_CROSS; g++) begin
        o_push[b][NLANES+g].slot  = u_group_r[b][g].slot;
        o_push[b][NLANES+g].entry = ENTRY_W'(u_group_r[b][g].code >> BSEL_W);
        for (int k = 0; k < NX; k++) begin
          if (u_x_bank_r[k][b] && u_in_group_r[g][k] && u_x_commit_r[k]) begin
            o_push[b][NLANES+g].valid = 1'b1;
            o_push[b][NLANES+g].value ^= u_value_r[k];
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every crossing delta of a committing decode has a queue input in its bank, and every queue
  // input carries only committed deltas: a commit lands whole or not at all.
  logic [NX-1:0] x_landed;
  always_comb begin
    for (int k = 0; k < NX; k++) begin
      x_landed[k] = 1'b0;
      for (int g = 0; g < DQ_CROSS; g++) begin
        if (p2_x_bank_r[k][p2_x_r[k].code[BSEL_W-1:0]] && p2_in_group_r[g][k]) x_landed[k] = 1'b1;
      end
    end
  end

  a_no_partial_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (x_commit & ~x_landed) == '0)
  else $error("committed crossing delta without a queue input");

  a_no_stale_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit & stale) == '0)
  else $error("stale decode committed");

  a_refused_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit & refused) == '0)
  else $error("refused decode committed");

  // The own delta stands for the XOR of the flipped positions' columns.
  logic [NDEC-1:0] own_mismatch;
  always_comb begin
    for (int d = 0; d < NDEC; d++) begin
      syn_t sum;
      sum = '0;
      for (int i = 0; i < SC_T; i++) begin
        if (2'(i) < p2_feed_r[d].count) sum ^= bfec_gf_pkg::sc_h(32'(p2_feed_r[d].pos[i]));
      end
      own_mismatch[d] = commit[d] && sum != p2_feed_r[d].syn;
    end
  end

  a_own_delta_is_flip_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_mismatch == '0)
  else $error("own delta differs from the columns of the flipped positions");

  // Consecutive codes of a lane sit in different banks, so a lane has at most one own delta
  // per bank and decision.
  logic [NBANKS-1:0][NLANES-1:0] own_clash;
  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      for (int l = 0; l < NLANES; l++) own_clash[b][l] = !$onehot0(p2_own_sel[b][l]);
    end
  end

  a_own_one_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_clash == '0)
  else $error("two own deltas of one lane in one bank");

  logic [NDEC-1:0] cand_vec;
  always_comb begin
    for (int d = 0; d < NDEC; d++) cand_vec[d] = p2_feed_r[d].cand;
  end

  a_commit_is_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit & ~cand_vec) == '0)
  else $error("commit of a decode that is not a candidate");
`endif

endmodule
