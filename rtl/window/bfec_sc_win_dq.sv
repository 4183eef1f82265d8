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
  // entries when they work out the room of a bank.
  dq_entry_t [NBANKS-1:0][INPUTS-1:0] in_r;

  always_ff @(posedge i_clk) begin
    in_r <= i_push;
    if (!i_rst_n) begin
      for (int b = 0; b < NBANKS; b++) begin
        for (int i = 0; i < INPUTS; i++) in_r[b][i].valid <= 1'b0;
      end
    end
  end

  // POP AND MERGE
  // The head leaves, then every input is compared at once with the entries left and with the
  // earlier inputs. An input that hits an entry XORs into it. The first input of a target that
  // hits none takes the next free entry, found by counting the new inputs before it, and
  // carries the later inputs of its target with it. The result is that of taking the inputs
  // one after another.
  localparam int unsigned POS_W = $clog2(DEPTH + INPUTS + 1);

  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      dq_entry_t [DEPTH-1:0] kept;
      logic [INPUTS-1:0][DEPTH-1:0] hit;
      logic [INPUTS-1:0][INPUTS-1:0] same;  // [i][i2]: input i2 < i has the target of input i
      logic [INPUTS-1:0] fresh;
      logic [INPUTS-1:0][POS_W-1:0] pos;
      logic [POS_W-1:0] used;

      o_wr[b] = q_r[b][0];
      for (int d = 0; d < DEPTH; d++) kept[d] = (d + 1 < DEPTH) ? q_r[b][d+1] : '0;
      used = '0;
      for (int d = 0; d < DEPTH; d++) used += POS_W'(kept[d].valid);

      // COMPARE
      for (int i = 0; i < INPUTS; i++) begin
        for (int d = 0; d < DEPTH; d++) begin
          hit[i][d] = in_r[b][i].valid && kept[d].valid && in_r[b][i].slot == kept[d].slot
              && in_r[b][i].entry == kept[d].entry;
        end
        for (int i2 = 0; i2 < INPUTS; i2++) begin
          same[i][i2] = i2 < i && in_r[b][i].valid && in_r[b][i2].valid
              && in_r[b][i].slot == in_r[b][i2].slot && in_r[b][i].entry == in_r[b][i2].entry;
        end
        fresh[i] = in_r[b][i].valid && hit[i] == '0 && same[i] == '0;
      end

      // FREE ENTRIES BY PREFIX COUNT
      for (int i = 0; i < INPUTS; i++) begin
        pos[i] = used;
        for (int i2 = 0; i2 < i; i2++) pos[i] += POS_W'(fresh[i2]);
      end

      overflow[b] = 1'b0;
      for (int i = 0; i < INPUTS; i++) begin
        if (fresh[i] && pos[i] >= POS_W'(DEPTH)) overflow[b] = 1'b1;
      end

      // ENTRIES
      for (int d = 0; d < DEPTH; d++) begin
        q_nxt[b][d] = kept[d];
        for (int i = 0; i < INPUTS; i++) begin
          if (hit[i][d]) q_nxt[b][d].value ^= in_r[b][i].value;
        end
        for (int i = 0; i < INPUTS; i++) begin
          if (fresh[i] && pos[i] == POS_W'(d)) begin
            q_nxt[b][d] = in_r[b][i];
            for (int i2 = i + 1; i2 < INPUTS; i2++) begin
              if (same[i2][i]) q_nxt[b][d].value ^= in_r[b][i2].value;
            end
          end
        end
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

  // QUEUED-DELTA QUERY
  always_comb begin
    for (int k = 0; k < QUERIES; k++) begin
      logic [BSEL_W-1:0] b;
      b = BSEL_W'(i_query_code[k]);
      o_query_hit[k] = 1'b0;
      for (int d = 0; d < DEPTH; d++) begin
        if (i_query_valid[k] && q_r[b][d].valid && q_r[b][d].slot == i_query_slot[k]
            && q_r[b][d].entry == ENTRY_W'(i_query_code[k] >> BSEL_W)) begin
          o_query_hit[k] = 1'b1;
        end
      end
      for (int i = 0; i < INPUTS; i++) begin
        if (i_query_valid[k] && in_r[b][i].valid && in_r[b][i].slot == i_query_slot[k]
            && in_r[b][i].entry == ENTRY_W'(i_query_code[k] >> BSEL_W)) begin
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
