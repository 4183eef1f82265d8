// Lost-update freedom of one delta queue in front of its syndrome bank.
module dq_props
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input dq_entry_t [DEC_LANES+DQ_CROSS-1:0] i_push
);

  localparam int unsigned INPUTS = DEC_LANES + DQ_CROSS;
  localparam int unsigned TARGETS = 4;  // slots 0 and 1, entries 0 and 1

  dq_entry_t [0:0] wr;
  logic [0:0][$clog2(DQ_DEPTH+1)-1:0] count;
  logic [0:0][$clog2(DQ_DEPTH+1)-1:0] count_next;
  logic [0:0] hit;

  bfec_sc_win_dq #(
      .NBANKS (1),
      .DEPTH  (DQ_DEPTH),
      .INPUTS (INPUTS),
      .QUERIES(1)
  ) u_dq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       ({i_push}),
      .o_wr         (wr),
      .o_count      (count),
      .o_count_next (count_next),
      .i_query_valid(1'b0),
      .i_query_slot ('0),
      .i_query_code ('0),
      .o_query_hit  (hit)
  );

  function automatic int unsigned target_of(input slot_t slot, input logic [ENTRY_W-1:0] entry);
    return 2 * int'(slot[0]) + int'(entry[0]);
  endfunction

  // STIMULUS LIMITS
  // Targets stay among four codes and values use bit 0 only: the queue moves every bit of a
  // value the same way and never looks at it, so one bit stands for all 33. Inputs pass the
  // queue's input stage and merge a cycle later. The commit stages never add more entries
  // than the queue has room for then, after the staged inputs merge and two heads leave,
  // which is the condition assumed here.
  logic [$clog2(INPUTS+1)-1:0] pushes;
  logic [$clog2(DQ_DEPTH+1)-1:0] left;

  logic [$clog2(DQ_DEPTH+INPUTS+1)-1:0] staged;

  always_comb begin
    pushes = '0;
    for (int i = 0; i < INPUTS; i++) pushes += i_push[i].valid;
    staged = count[0] == '0 ? '0 : count[0] - 1'b1;
    for (int i = 0; i < INPUTS; i++) staged += u_dq.in_r[0][i].valid;
    left = staged == '0 ? '0 : ($bits(left))'(staged - 1'b1);
  end

  always @(posedge i_clk) begin
    for (int i = 0; i < INPUTS; i++) begin
      assume (i_push[i].slot[SLOT_W-1:1] == '0 && i_push[i].entry[ENTRY_W-1:1] == '0);
      assume (i_push[i].value[SYN_W-1:1] == '0);
    end
    if (i_rst_n) assume (32'(pushes) + 32'(left) <= DQ_DEPTH);
  end

  // REFERENCE: the store behind the queue and the XOR of every delta ever pushed
  syn_t store_r[TARGETS];
  syn_t shadow_r[TARGETS];
  syn_t pending[TARGETS];
  logic [TARGETS-1:0] agree;
  logic [TARGETS-1:0] unique_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < TARGETS; t++) begin
        store_r[t]  <= '0;
        shadow_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TARGETS; t++) begin
        syn_t pushed;
        pushed = '0;
        for (int i = 0; i < INPUTS; i++) begin
          if (i_push[i].valid && target_of(i_push[i].slot, i_push[i].entry) == t)
            pushed ^= i_push[i].value;
        end
        shadow_r[t] <= shadow_r[t] ^ pushed;
        if (wr[0].valid && target_of(wr[0].slot, wr[0].entry) == t)
          store_r[t] <= store_r[t] ^ wr[0].value;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TARGETS; t++) begin
      int unsigned holders;
      pending[t] = '0;
      holders = 0;
      for (int d = 0; d < DQ_DEPTH; d++) begin
        if (u_dq.q_r[0][d].valid && target_of(u_dq.q_r[0][d].slot, u_dq.q_r[0][d].entry) == t) begin
          pending[t] ^= u_dq.q_r[0][d].value;
          holders++;
        end
      end
      for (int i = 0; i < INPUTS; i++) begin
        if (u_dq.in_r[0][i].valid && target_of(u_dq.in_r[0][i].slot, u_dq.in_r[0][i].entry) == t)
          pending[t] ^= u_dq.in_r[0][i].value;
      end
      agree[t] = (store_r[t] ^ pending[t]) == shadow_r[t];
      unique_entry[t] = holders <= 1;
    end
  end

  // PROPERTIES
  // Every delta reaches the store exactly once: what the store holds plus what is still
  // queued is always the XOR of everything pushed.
  a_no_lost_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) agree == '1);

  // One entry per target, so each target costs one write.
  a_one_entry_per_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unique_entry == '1);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dq.overflow == '0);

  a_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_dq.q_r[0][1].valid || u_dq.q_r[0][0].valid);

  // The look-ahead of the cycle before is the count now.
  logic [$clog2(DQ_DEPTH+1)-1:0] count_next_r;
  logic count_next_known_r = 1'b0;

  always_ff @(posedge i_clk) begin
    count_next_r <= count_next[0];
    count_next_known_r <= i_rst_n;
  end

  a_count_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_next_known_r || count[0] == count_next_r);

  // The proof starts in reset.
  logic first_r = 1'b1;
  always_ff @(posedge i_clk) first_r <= 1'b0;
  always_comb if (first_r) assume (!i_rst_n);

endmodule
