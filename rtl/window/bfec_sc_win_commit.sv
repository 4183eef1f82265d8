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

    // queue occupancy at the start of this cycle
    input logic [NBANKS-1:0][DQ_CNT_W-1:0] i_dq_count,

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

  // STAGE 1: TARGETS
  // The valid bits of the first two stages are reset, so that a decision in the first cycles
  // after reset never acts on what was in flight before it.
  feed_t [NDEC-1:0] p1_feed_r;
  target_t [NX-1:0] p1_x_r;
  logic [NX-1:0] p1_row_part_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NLANES; l++) begin
      for (int m = 0; m < LCODES; m++) begin
        feed_t f;
        f = i_feed[l][m];
        p1_feed_r[LCODES*l+m] <= f;
        for (int i = 0; i < SC_T; i++) begin
          logic row_part;
          row_part = f.pos[i][POS_SIDE_BIT];
          p1_x_r[SC_T*(LCODES*l+m)+i].valid  <= f.cand && 2'(i) < f.count;
          p1_x_r[SC_T*(LCODES*l+m)+i].slot   <= row_part ? i_slot_tab[f.ofs+2] : i_slot_tab[f.ofs];
          p1_x_r[SC_T*(LCODES*l+m)+i].code   <= f.pos[i][CODE_W-1:0];
          p1_row_part_r[SC_T*(LCODES*l+m)+i] <= row_part;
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
    end
  end

  // STAGE 2: GROUPS PER BANK, ROOM NEEDED, VALUES, STALE BITS
  // Crossing deltas with the same target form one group led by the first of them. Taking the
  // codes in decoder order, pre_all counts the distinct targets (own deltas apart) that codes
  // 0..d put into each bank and pre_x the crossing ones; a bank takes at most DQ_CROSS
  // crossing groups a cycle, so one code with all its positions in one bank always fits an
  // empty queue.
  logic [NX-1:0] p2_leader;
  logic [NX-1:0][CNT3_W-1:0] rank;
  logic [NBANKS-1:0][NX-1:0] leader_bank;
  target_t [NBANKS-1:0][DQ_CROSS-1:0] p2_group;
  logic [NBANKS-1:0][DQ_CROSS-1:0][NX-1:0] p2_member;
  logic [NBANKS-1:0][NLANES-1:0][LCODES-1:0] p2_own_sel;  // code of the lane with its own delta in the bank
  logic [NDEC-1:0][NBANKS-1:0] p2_touch;
  logic [NDEC-1:0][NBANKS-1:0][CNT3_W-1:0] p2_pre_x;
  logic [NDEC-1:0][NBANKS-1:0][CNT3_W-1:0] p2_pre_all;
  syn_t [NDEC-1:0][1:0] p2_h;  // [0] h(512 + r), [1] h(r)
  logic [NDEC-1:0] p2_mark_hit;

  always_comb begin
    for (int k = 0; k < NX; k++) begin
      p2_leader[k] = p1_x_r[k].valid;
      for (int k2 = 0; k2 < k; k2++) begin
        if (p1_x_r[k2].valid && p1_x_r[k2].slot == p1_x_r[k].slot
            && p1_x_r[k2].code == p1_x_r[k].code) begin
          p2_leader[k] = 1'b0;
        end
      end
    end

    // Rank of each leader among the leaders of its bank, all in parallel.
    for (int k = 0; k < NX; k++) begin
      logic [NX-1:0] earlier;
      earlier = '0;
      for (int k2 = 0; k2 < k; k2++) begin
        earlier[k2] = p2_leader[k2] && p1_x_r[k2].code[BSEL_W-1:0] == p1_x_r[k].code[BSEL_W-1:0];
      end
      rank[k] = $countones(earlier) > DQ_CROSS ? '1 : CNT3_W'($countones(earlier));
    end
    for (int b = 0; b < NBANKS; b++) begin
      for (int k = 0; k < NX; k++) begin
        leader_bank[b][k] = p2_leader[k] && p1_x_r[k].code[BSEL_W-1:0] == BSEL_W'(b);
      end
    end

    p2_group = '0;
    for (int b = 0; b < NBANKS; b++) begin
      for (int g = 0; g < DQ_CROSS; g++) begin
        for (int k = 0; k < NX; k++) begin
          if (leader_bank[b][k] && rank[k] == CNT3_W'(g)) p2_group[b][g] = p1_x_r[k];
        end
      end
      for (int g = 0; g < DQ_CROSS; g++) begin
        for (int k = 0; k < NX; k++) begin
          p2_member[b][g][k] = p2_group[b][g].valid && p1_x_r[k].valid
              && p1_x_r[k].slot == p2_group[b][g].slot && p1_x_r[k].code == p2_group[b][g].code;
        end
      end
    end

    for (int b = 0; b < NBANKS; b++) begin
      for (int l = 0; l < NLANES; l++) begin
        for (int m = 0; m < LCODES; m++) begin
          p2_own_sel[b][l][m] = p1_feed_r[LCODES*l+m].cand
              && p1_feed_r[LCODES*l+m].code[BSEL_W-1:0] == BSEL_W'(b);
        end
      end
    end

    // Room needed by codes 0..d, as parallel counts over the deltas of those codes.
    for (int b = 0; b < NBANKS; b++) begin
      for (int d = 0; d < NDEC; d++) begin
        logic [  NX-1:0] upto;
        logic [NDEC-1:0] own_upto;
        upto = '0;
        own_upto = '0;
        for (int k = 0; k < SC_T * (d + 1); k++) upto[k] = leader_bank[b][k];
        for (int d2 = 0; d2 <= d; d2++) begin
          own_upto[d2] = p1_feed_r[d2].cand && p1_feed_r[d2].code[BSEL_W-1:0] == BSEL_W'(b);
        end
        p2_pre_x[d][b] = $countones(upto) > DQ_CROSS ? '1 : CNT3_W'($countones(upto));
        p2_pre_all[d][b] = $countones(upto) + $countones(own_upto) > DQ_DEPTH ? '1 :
            CNT3_W'($countones(upto) + $countones(own_upto));
        p2_touch[d][b] = own_upto[d];
        for (int i = 0; i < SC_T; i++) begin
          if (p1_x_r[SC_T*d+i].valid && p1_x_r[SC_T*d+i].code[BSEL_W-1:0] == BSEL_W'(b)) begin
            p2_touch[d][b] = 1'b1;
          end
        end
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
  logic [NBANKS-1:0][DQ_CROSS-1:0][NX-1:0] p2_member_r;
  logic [NBANKS-1:0][NLANES-1:0][LCODES-1:0] p2_own_sel_r;
  logic [NDEC-1:0][NBANKS-1:0] p2_touch_r;
  logic [NDEC-1:0][NBANKS-1:0][CNT3_W-1:0] p2_pre_x_r;
  logic [NDEC-1:0][NBANKS-1:0][CNT3_W-1:0] p2_pre_all_r;
  logic [NDEC-1:0] p2_stale_r;

  always_ff @(posedge i_clk) begin
    p2_feed_r <= p1_feed_r;
    p2_x_r <= p1_x_r;
    p2_group_r <= p2_group;
    p2_member_r <= p2_member;
    p2_own_sel_r <= p2_own_sel;
    p2_touch_r <= p2_touch;
    p2_pre_x_r <= p2_pre_x;
    p2_pre_all_r <= p2_pre_all;
    for (int k = 0; k < NX; k++) p2_value_r[k] <= p2_h[k/SC_T][p1_row_part_r[k]];
    for (int d = 0; d < NDEC; d++) p2_stale_r[d] <= i_query_bit[d] || p2_mark_hit[d];
    if (!i_rst_n) begin
      for (int d = 0; d < NDEC; d++) begin
        p2_feed_r[d].valid  <= 1'b0;
        p2_feed_r[d].cand   <= 1'b0;
        p2_feed_r[d].vetoed <= 1'b0;
      end
      for (int k = 0; k < NX; k++) p2_x_r[k].valid <= 1'b0;
    end
  end

  // STAGE 3: DECISION
  // Room in a bank is what is left when this decision's inputs merge, two cycles from now. The
  // queue loses its head at the end of each of these cycles if it has one, and the inputs of
  // the last two decisions merge first, each counted as a new entry.
  logic [NBANKS-1:0][CNT3_W-1:0] room;
  logic [NBANKS-1:0][CNT3_W-1:0] adding;  // queue inputs this decision makes per bank
  logic [NBANKS-1:0][CNT3_W-1:0] adding_r;
  logic [NBANKS-1:0][CNT3_W-1:0] adding_2_r;
  logic [NDEC-1:0] refused;
  logic [NDEC-1:0] stale;
  logic [NDEC-1:0] commit;
  logic [NX-1:0] x_commit;

  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      logic [CNT3_W+1:0] held;
      held = (CNT3_W + 2)'(i_dq_count[b]);
      held = (held == '0 ? held : held - 1'b1) + (CNT3_W + 2)'(adding_2_r[b]);
      held = (held == '0 ? held : held - 1'b1) + (CNT3_W + 2)'(adding_r[b]);
      held = held == '0 ? held : held - 1'b1;
      room[b] = held >= (CNT3_W + 2)'(DQ_DEPTH) ? '0 : CNT3_W'((CNT3_W + 2)'(DQ_DEPTH) - held);
    end

    for (int d = 0; d < NDEC; d++) begin
      refused[d] = 1'b0;
      for (int b = 0; b < NBANKS; b++) begin
        if (p2_touch_r[d][b] && (p2_pre_all_r[d][b] > room[b]
            || p2_pre_x_r[d][b] > CNT3_W'(DQ_CROSS))) begin
          refused[d] = p2_feed_r[d].cand;
        end
      end
      stale[d] = p2_feed_r[d].valid && p2_stale_r[d];
      for (int k = 0; k < NX; k++) begin
        if (o_mark[k].valid && o_mark[k].slot == i_slot_tab[p2_feed_r[d].ofs+1]
            && o_mark[k].code == p2_feed_r[d].code) begin
          stale[d] = p2_feed_r[d].valid;
        end
      end
    end

    // First-half commits come first; their deltas stale second-half codes of the same cycle.
    for (int d = 0; d < NDEC; d++) begin
      commit[d] = !p2_feed_r[d].half && p2_feed_r[d].cand && !stale[d] && !refused[d];
    end
    for (int d = 0; d < NDEC; d++) begin
      if (p2_feed_r[d].half) begin
        for (int k = 0; k < NX; k++) begin
          if (commit[k/SC_T] && p2_x_r[k].valid
              && p2_x_r[k].slot == i_slot_tab[p2_feed_r[d].ofs+1]
              && p2_x_r[k].code == p2_feed_r[d].code) begin
            stale[d] = p2_feed_r[d].valid;
          end
        end
      end
    end
    for (int d = 0; d < NDEC; d++) begin
      if (p2_feed_r[d].half) commit[d] = p2_feed_r[d].cand && !stale[d] && !refused[d];
    end

    for (int k = 0; k < NX; k++) x_commit[k] = p2_x_r[k].valid && commit[k/SC_T];
  end

  // Inputs that these decisions add to each bank, before merging.
  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      logic [NLANES+DQ_CROSS-1:0] input_used;
      for (int l = 0; l < NLANES; l++)
      input_used[l] = |(p2_own_sel_r[b][l] & commit[LCODES*l+:LCODES]);
      for (int g = 0; g < DQ_CROSS; g++) input_used[NLANES+g] = |(p2_member_r[b][g] & x_commit);
      adding[b] = CNT3_W'($countones(input_used));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adding_r   <= '0;
      adding_2_r <= '0;
    end else begin
      adding_r   <= adding;
      adding_2_r <= adding_r;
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
  logic [NDEC-1:0] vetoed;

  always_comb begin
    for (int d = 0; d < NDEC; d++) vetoed[d] = p2_feed_r[d].valid && p2_feed_r[d].vetoed;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ev_flips <= '0;
      o_ev_veto <= '0;
      o_ev_stale <= '0;
      o_ev_refused <= '0;
    end else begin
      o_ev_flips <= $bits(o_ev_flips)'($countones(x_commit));
      o_ev_stale <= $bits(o_ev_stale)'($countones(stale));
      o_ev_veto <= $bits(o_ev_veto)'($countones(vetoed & ~stale));
      o_ev_refused <= $bits(o_ev_refused)'($countones(refused & ~stale));
    end
  end

  // STAGE 4: QUEUE INPUTS AND MARKS
  // Everything a queue input needs except the commit bits is registered here, so the inputs
  // of the next cycle are one AND-OR or XOR level of the commit bits deep.
  logic [NBANKS-1:0][DQ_CROSS-1:0][NX-1:0] u_member_r;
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
    u_member_r <= p2_member_r;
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
          if (u_member_r[b][g][k] && u_x_commit_r[k]) begin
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
        if (p2_member_r[p2_x_r[k].code[BSEL_W-1:0]][g][k]) x_landed[k] = 1'b1;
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
