// Lost-update and stale-rule properties of the commit stages, bound into the window.
module bfec_sc_win_commit_sva
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input slot_t     [PASS_SETS+1:0]                         i_slot_tab,
    input feed_t     [DEC_LANES-1:0][        LANE_CODES-1:0] i_feed,
    input logic      [DEC_LANES-1:0][        LANE_CODES-1:0] i_commit,
    input dq_entry_t [    BANKS-1:0][DEC_LANES+DQ_CROSS-1:0] i_push,
    input dq_entry_t [    BANKS-1:0]                         i_wr,
    input dq_entry_t [    BANKS-1:0][          DQ_DEPTH-1:0] i_queue,
    input dq_entry_t [    BANKS-1:0][DEC_LANES+DQ_CROSS-1:0] i_stage,
    input logic      [    BANKS-1:0]                         i_overflow
);

  localparam int unsigned INPUTS = DEC_LANES + DQ_CROSS;

  typedef logic [SLOT_W+CODE_W-1:0] key_t;

  function automatic key_t key_of(input slot_t slot, input code_t code);
    return {slot, code};
  endfunction

  function automatic key_t entry_key(input dq_entry_t e, input int unsigned bank);
    return {e.slot, e.entry, BANK_W'(bank)};
  endfunction

  // REFERENCE
  // Accepted deltas are worked out from the decided codes' own feeds, two cycles after they
  // enter the commit stages. Per code the model keeps the XOR of accepted deltas not yet
  // written by the delta port, and the cycle of the last such write.
  feed_t [DEC_LANES-1:0][LANE_CODES-1:0] feed_1_r;
  feed_t [DEC_LANES-1:0][LANE_CODES-1:0] feed_2_r;
  syn_t open_sum[key_t];
  longint last_write[key_t];
  longint cycle;

  always_ff @(posedge i_clk) begin
    feed_1_r <= i_feed;
    feed_2_r <= feed_1_r;
  end

  typedef struct {
    key_t key;
    syn_t value;
  } delta_rec_t;

  // deltas of one decode, own delta first
  function automatic void deltas_of(input feed_t f, ref delta_rec_t list[$]);
    list.delete();
    list.push_back('{key_of(i_slot_tab[f.ofs+1], f.code), f.syn});
    for (int i = 0; i < SC_T; i++) begin
      logic  row_part;
      slot_t slot;
      if (2'(i) < f.count) begin
        row_part = f.pos[i][POS_SIDE_BIT];
        slot = row_part ? i_slot_tab[f.ofs+2] : i_slot_tab[f.ofs];
        list.push_back('{key_of(slot, f.pos[i][CODE_W-1:0]), cross_value(f.code, row_part)});
      end
    end
  endfunction

  // CHECKS
  int unsigned lost;  // codes whose open sum differs from what is still queued
  int unsigned stale_commits;  // committing decodes that missed an accepted delta
  int unsigned queued_commits;  // committing decodes with a delta of their code still queued

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_sum.delete();
      last_write.delete();
      cycle = 0;
      lost = 0;
      stale_commits = 0;
      queued_commits = 0;
    end else begin
      syn_t queued[key_t];
      syn_t this_cycle[key_t];
      int unsigned n_lost;
      int unsigned n_stale;
      int unsigned n_queued;
      queued.delete();
      this_cycle.delete();
      n_lost   = 0;
      n_stale  = 0;
      n_queued = 0;

      // What the queues, their input stages and this cycle's queue inputs still carry.
      for (int b = 0; b < BANKS; b++) begin
        for (int e = 0; e < DQ_DEPTH; e++) begin
          if (i_queue[b][e].valid) begin
            key_t k;
            k = entry_key(i_queue[b][e], b);
            queued[k] = (queued.exists(k) ? queued[k] : '0) ^ i_queue[b][e].value;
          end
        end
        for (int i = 0; i < INPUTS; i++) begin
          if (i_stage[b][i].valid) begin
            key_t k;
            k = entry_key(i_stage[b][i], b);
            queued[k] = (queued.exists(k) ? queued[k] : '0) ^ i_stage[b][i].value;
          end
          if (i_push[b][i].valid) begin
            key_t k;
            k = entry_key(i_push[b][i], b);
            queued[k] = (queued.exists(k) ? queued[k] : '0) ^ i_push[b][i].value;
          end
        end
      end

      // Decisions of this cycle in commit order: first half, then decoder index.
      for (int half = 0; half < 2; half++) begin
        for (int d = 0; d < DECODERS; d++) begin
          feed_t f;
          delta_rec_t list[$];
          key_t own;
          f = feed_2_r[d/LANE_CODES][d%LANE_CODES];
          if (f.valid && f.half == 1'(half) && i_commit[d/LANE_CODES][d%LANE_CODES]) begin
            deltas_of(f, list);
            own = list[0].key;
            if (this_cycle.exists(own)) n_stale++;
            if (last_write.exists(own) && last_write[own] >= cycle - LAT_COMMIT) n_stale++;
            if (queued.exists(own)) n_queued++;
            foreach (list[n]) begin
              this_cycle[list[n].key] = (this_cycle.exists(list[n].key) ? this_cycle[list[n].key] :
                                         '0) ^ list[n].value;
            end
          end
        end
      end

      // Open sums against the queues, before this cycle's decisions and writes.
      foreach (open_sum[k]) begin
        if (open_sum[k] != (queued.exists(k) ? queued[k] : '0)) n_lost++;
      end
      foreach (queued[k]) begin
        if (!open_sum.exists(k) && queued[k] != '0) n_lost++;
      end

      lost = n_lost;
      stale_commits = n_stale;
      queued_commits = n_queued;

      // Update with this cycle's writes and decisions.
      for (int b = 0; b < BANKS; b++) begin
        if (i_wr[b].valid) begin
          key_t k;
          k = entry_key(i_wr[b], b);
          open_sum[k] = (open_sum.exists(k) ? open_sum[k] : '0) ^ i_wr[b].value;
          last_write[k] = cycle;
        end
      end
      foreach (this_cycle[k]) open_sum[k] = (open_sum.exists(k) ? open_sum[k] : '0) ^ this_cycle[k];
      foreach (open_sum[k]) if (open_sum[k] == '0) open_sum.delete(k);
      cycle++;
    end
  end

  // PROPERTIES
  // Each count is that of the cycle before, because the checks above run at the clock edge.
  a_sva_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_overflow == '0)
  else $error("delta queue overflow");

  a_sva_no_lost_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost == 0)
  else
    $error(
        "%0d codes: accepted deltas differ from what reached the store and the queues",
        $sampled(
            lost
        )
    );

  a_sva_commit_reads_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_commits == 0)
  else $error("%0d commits of codes that missed an accepted delta", $sampled(stale_commits));

  a_sva_commit_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_commits == 0)
  else $error("%0d commits of codes with a delta still queued", $sampled(queued_commits));

endmodule

bind bfec_sc_window bfec_sc_win_commit_sva u_commit_sva (
    .i_clk     (i_clk),
    .i_rst_n   (rst_n),
    .i_slot_tab(slot_tab_r),
    .i_feed    (feed),
    .i_commit  (commit),
    .i_push    (push),
    .i_wr      (dq_wr),
    .i_queue   (u_dq.q_r),
    .i_stage   (u_dq.in_r),
    .i_overflow(u_dq.overflow)
);
