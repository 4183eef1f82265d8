// Delta queues of the staircase window: one merging queue per syndrome bank.
module bfec_sc_win_dq
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
#(
    parameter int unsigned NBANKS  = BANKS,
    parameter int unsigned DEPTH   = DQ_DEPTH,
    parameter int unsigned INPUTS  = DEC_LANES + DQ_CROSS,
    parameter int unsigned QUERIES = DECODERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // deltas of one commit cycle, in append order per bank
    input dq_entry_t [NBANKS-1:0][INPUTS-1:0] i_push,

    // oldest entry of each bank, written into the store this cycle
    output dq_entry_t [NBANKS-1:0] o_wr,
    output logic [NBANKS-1:0][$clog2(DEPTH+1)-1:0] o_count,
    output logic [NBANKS-1:0][$clog2(DEPTH+1)-1:0] o_count_next,  // count at the start of the next cycle

    // is a delta for this code queued or in the input stage
    input  logic  [QUERIES-1:0] i_query_valid,
    input  slot_t [QUERIES-1:0] i_query_slot,
    input  code_t [QUERIES-1:0] i_query_code,
    output logic  [QUERIES-1:0] o_query_hit
);

  localparam int unsigned BSEL_W = (NBANKS > 1) ? $clog2(NBANKS) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  dq_entry_t [NBANKS-1:0][DEPTH-1:0] q_r;
  dq_entry_t [NBANKS-1:0][DEPTH-1:0] q_nxt;
  logic [NBANKS-1:0] overflow;

  // INPUT STAGE
  // The queue inputs of a decision are registered before they merge, which takes the commit
  // stages' XOR trees and the merge into separate cycles. The commit stages count these
  // entries when they work out the room of a bank. The inputs are also compared with each other
  // here, where they arrive with time to spare.
  dq_entry_t [NBANKS-1:0][INPUTS-1:0] in_r;
  logic [NBANKS-1:0][INPUTS-1:0][INPUTS-1:0] same_nxt;
  logic [NBANKS-1:0][INPUTS-1:0][INPUTS-1:0] same_r;  // [i][i2]: input i2 < i has the target of input i

  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      for (int i = 0; i < INPUTS; i++) begin
        for (int i2 = 0; i2 < INPUTS; i2++) begin
          same_nxt[b][i][i2] = i2 < i && i_push[b][i].valid && i_push[b][i2].valid
              && i_push[b][i].slot == i_push[b][i2].slot && i_push[b][i].entry == i_push[b][i2].entry;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    in_r   <= i_push;
    same_r <= same_nxt;
    if (!i_rst_n) begin
      for (int b = 0; b < NBANKS; b++) begin
        for (int i = 0; i < INPUTS; i++) in_r[b][i].valid <= 1'b0;
      end
    end
  end

  // POP AND MERGE
  // The head leaves, then every input is compared at once with the entries left. An input that
  // hits an entry XORs into it. The first input of a target that hits none takes the next free
  // entry and carries the later inputs of its target with it. The result is that of taking the
  // inputs one after another.
  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      dq_entry_t [DEPTH-1:0] kept;
      logic [CNT_W-1:0] used;
      logic [INPUTS-1:0][DEPTH-1:0] hit;
      logic [INPUTS-1:0] fresh;
      syn_t [INPUTS-1:0] merged;  // input value with those of its later duplicates
      logic [DEPTH:0] fill;  // [t]: at least t entries taken ahead of the input
      logic [INPUTS-1:0][DEPTH-1:0] take;  // [i][d]: input i starts entry d

      o_wr[b] = q_r[b][0];
      for (int d = 0; d < DEPTH; d++) kept[d] = (d + 1 < DEPTH) ? q_r[b][d+1] : '0;
      used = '0;
      for (int d = 0; d < DEPTH; d++) used += CNT_W'(kept[d].valid);

      // COMPARE
      for (int i = 0; i < INPUTS; i++) begin
        for (int d = 0; d < DEPTH; d++) begin
          hit[i][d] = in_r[b][i].valid && kept[d].valid && in_r[b][i].slot == kept[d].slot
              && in_r[b][i].entry == kept[d].entry;
        end
        fresh[i]  = in_r[b][i].valid && hit[i] == '0 && same_r[b][i] == '0;
        merged[i] = in_r[b][i].value;
        for (int i2 = i + 1; i2 < INPUTS; i2++) begin
          if (same_r[b][i2][i]) merged[i] ^= in_r[b][i2].value;
        end
      end

      // FREE ENTRIES
      // The fill level is a thermometer, so each fresh input only shifts it and the entry it
      // takes is one AND of two neighbouring bits.
      for (int t = 0; t <= DEPTH; t++) fill[t] = used >= CNT_W'(t);
      overflow[b] = 1'b0;
      for (int i = 0; i < INPUTS; i++) begin
        if (fresh[i] && fill[DEPTH]) overflow[b] = 1'b1;
        for (int d = 0; d < DEPTH; d++) take[i][d] = fresh[i] && fill[d] && !fill[d+1];
        if (fresh[i]) fill = {fill[DEPTH-1:0], 1'b1};
      end

      // ENTRIES
      // At most one input takes an entry, so the new entry is an AND-OR of the inputs.
      for (int d = 0; d < DEPTH; d++) begin
        dq_entry_t started;
        started = '0;
        for (int i = 0; i < INPUTS; i++) begin
          if (take[i][d]) begin
            started.valid = 1'b1;
            started.slot |= in_r[b][i].slot;
            started.entry |= in_r[b][i].entry;
            started.value |= merged[i];
          end
        end
        q_nxt[b][d] = kept[d];
        for (int i = 0; i < INPUTS; i++) begin
          if (hit[i][d]) q_nxt[b][d].value ^= in_r[b][i].value;
        end
        if (started.valid) q_nxt[b][d] = started;
      end
    end
  end

  // Entry payloads are qualified by their valid bits and need no reset.
  logic [NBANKS-1:0][DEPTH-1:0] valid_r;
  dq_entry_t [NBANKS-1:0][DEPTH-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int b = 0; b < NBANKS; b++) begin
        for (int d = 0; d < DEPTH; d++) valid_r[b][d] <= q_nxt[b][d].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= q_nxt;
  end

  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      for (int d = 0; d < DEPTH; d++) begin
        q_r[b][d] = data_r[b][d];
        q_r[b][d].valid = valid_r[b][d];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      o_count[b] = '0;
      for (int d = 0; d < DEPTH; d++) begin
        if (q_r[b][d].valid) o_count[b] = CNT_W'(d + 1);
      end
    end
  end

  // COUNT LOOK-AHEAD
  // The commit stages register the count before their decision, so the queue hands them the
  // count of the next cycle. After this cycle's merge the next head leaves, and the pushes
  // arriving now merge next. The targets left after that head are those of the kept entries
  // and of every valid staged input, without the head's own, because a queue holds at most one
  // entry per target. Nothing here waits for the merge.
  logic [NBANKS-1:0][CNT_W-1:0] ahead_nxt;
  logic [NBANKS-1:0][CNT_W-1:0] ahead_r;

  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      logic head_valid;  // head of the next cycle
      slot_t head_slot;
      logic [ENTRY_W-1:0] head_entry;
      logic [INPUTS-1:0] fresh_next;
      logic [CNT_W:0] sum;

      head_valid = q_r[b][1].valid;
      head_slot  = q_r[b][1].slot;
      head_entry = q_r[b][1].entry;
      if (!q_r[b][1].valid) begin
        for (int i = INPUTS - 1; i >= 0; i--) begin
          if (in_r[b][i].valid) begin
            head_valid = 1'b1;
            head_slot  = in_r[b][i].slot;
            head_entry = in_r[b][i].entry;
          end
        end
      end

      for (int p = 0; p < INPUTS; p++) begin
        logic queued;
        queued = 1'b0;
        for (int d = 1; d < DEPTH; d++) begin
          if (q_r[b][d].valid && q_r[b][d].slot == i_push[b][p].slot
              && q_r[b][d].entry == i_push[b][p].entry) begin
            queued = 1'b1;
          end
        end
        for (int i = 0; i < INPUTS; i++) begin
          if (in_r[b][i].valid && in_r[b][i].slot == i_push[b][p].slot
              && in_r[b][i].entry == i_push[b][p].entry) begin
            queued = 1'b1;
          end
        end
        if (head_valid && head_slot == i_push[b][p].slot && head_entry == i_push[b][p].entry) begin
          queued = 1'b0;
        end
        fresh_next[p] = i_push[b][p].valid && !queued && same_nxt[b][p] == '0;
      end

      sum = (CNT_W + 1)'(ahead_r[b] == '0 ? ahead_r[b] : ahead_r[b] - 1'b1);
      for (int p = 0; p < INPUTS; p++) sum += (CNT_W + 1)'(fresh_next[p]);
      ahead_nxt[b] = sum > (CNT_W + 1)'(DEPTH) ? CNT_W'(DEPTH) : CNT_W'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ahead_r <= '0;
    else ahead_r <= ahead_nxt;
  end

  assign o_count_next = ahead_r;

  // QUEUED-DELTA QUERY
  // The query takes its bank by AND-OR with a one-hot decode of the code, so no code bit drives
  // the selects of a wide multiplexer.
  always_comb begin
    for (int k = 0; k < QUERIES; k++) begin
      dq_entry_t [ DEPTH-1:0] queued;
      dq_entry_t [INPUTS-1:0] staged;
      queued = '0;
      staged = '0;
      for (int b = 0; b < NBANKS; b++) begin
        if (NBANKS == 1 || BSEL_W'(i_query_code[k]) == BSEL_W'(b)) begin
          queued |= q_r[b];
          staged |= in_r[b];
        end
      end
      o_query_hit[k] = 1'b0;
      for (int d = 0; d < DEPTH; d++) begin
        if (i_query_valid[k] && queued[d].valid && queued[d].slot == i_query_slot[k]
            && queued[d].entry == ENTRY_W'(i_query_code[k] >> BSEL_W)) begin
          o_query_hit[k] = 1'b1;
        end
      end
      for (int i = 0; i < INPUTS; i++) begin
        if (i_query_valid[k] && staged[i].valid && staged[i].slot == i_query_slot[k]
            && staged[i].entry == ENTRY_W'(i_query_code[k] >> BSEL_W)) begin
          o_query_hit[k] = 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow == '0)
  else $error("delta queue overflow, a commit was accepted without room");

  a_count_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_count == $past(o_count_next))
  else $error("queue count differs from the look-ahead of the cycle before");

  for (genvar b = 0; b < NBANKS; b++) begin : g_assert
    for (genvar d = 1; d < DEPTH; d++) begin : g_contiguous
      a_contiguous :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          q_r[b][d].valid |-> q_r[b][d-1].valid)
      else $error("delta queue entries not contiguous");
    end
  end
`endif

endmodule
