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

    // is a delta for this code still queued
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

  // POP AND MERGE
  // The head leaves first, then each input XORs into the entry holding its target or takes
  // the next free one, so all deltas for one code share a single entry and a single write.
  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      logic [CNT_W-1:0] used;
      o_wr[b] = q_r[b][0];
      overflow[b] = 1'b0;
      for (int d = 0; d < DEPTH; d++) begin
        q_nxt[b][d] = (d + 1 < DEPTH) ? q_r[b][d+1] : '0;
      end
      used = '0;
      for (int d = 0; d < DEPTH; d++) begin
        if (q_nxt[b][d].valid) used = CNT_W'(d + 1);
      end
      for (int i = 0; i < INPUTS; i++) begin
        logic found;
        found = 1'b0;
        if (i_push[b][i].valid) begin
          for (int d = 0; d < DEPTH; d++) begin
            if (q_nxt[b][d].valid && q_nxt[b][d].slot == i_push[b][i].slot
                && q_nxt[b][d].entry == i_push[b][i].entry) begin
              q_nxt[b][d].value ^= i_push[b][i].value;
              found = 1'b1;
            end
          end
          if (!found) begin
            if (used < CNT_W'(DEPTH)) q_nxt[b][used] = i_push[b][i];
            else overflow[b] = 1'b1;
            used = used + 1'b1;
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
            && q_r[b][d].entry == i_query_code[k][CODE_W-1:BANK_W]) begin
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
