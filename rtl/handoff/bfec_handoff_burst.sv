// Saturated LLR runs of the inner decoder's input words, queued until their decoded words arrive.
module bfec_handoff_burst
  import bfec_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [UNSAT_W-1:0] i_n_burst,

    // word entering the inner decoder
    input logic             i_llr_valid,
    input llr_t [LANES-1:0] i_llr,

    // decoded word leaving the inner decoder
    input  logic                    i_pop,
    output logic [CW_PER_CYCLE-1:0] o_mark,    // run marks of the popped word's codewords
    output logic                    o_join,    // codeword 0 joins the previous word's codeword 3
    output logic                    o_starts,  // codeword 0 starts with a saturated LLR
    output logic                    o_ends     // codeword 3 ends with one
);

  localparam int unsigned RUN_MAX = 15;  // runs are counted up to this length
  localparam int unsigned RUN_W = $clog2(RUN_MAX + 1);
  localparam int unsigned DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic signed [LLR_W-1:0] SAT_LLR = LLR_W'(RUN_MAX);

  typedef logic [RUN_MAX:1] therm_t;  // bit k: a run of at least k

  typedef struct packed {
    logic                    starts;
    logic                    ends;
    logic                    join_prev;
    logic [CW_PER_CYCLE-1:0] mark;
  } entry_t;

  // SATURATED RUNS
  // Stage 1 keeps thermometer codes: for every k up to 15, whether the codeword holds a run of k,
  // and whether it starts or ends with one. The run length is chosen in stage 2, so a change
  // of n_burst needs nothing recomputed here.
  logic   [CW_PER_CYCLE-1:0][INNER_N-1:0] sat;
  therm_t [CW_PER_CYCLE-1:0]              any_in;
  therm_t [CW_PER_CYCLE-1:0]              head_in;
  therm_t [CW_PER_CYCLE-1:0]              tail_in;

  always_comb begin
    for (int w = 0; w < CW_PER_CYCLE; w++) begin
      for (int n = 0; n < INNER_N; n++) begin
        sat[w][n] = i_llr[INNER_N*w+n] >= SAT_LLR || i_llr[INNER_N*w+n] <= -SAT_LLR;
      end
    end
  end

  // A run of k is a run of a, the largest power of two below k, followed by one of k - a, which
  // keeps every window at four AND levels.
  function automatic int unsigned low_part(input int unsigned k);
    return (k > 8) ? 8 : ((k > 4) ? 4 : ((k > 2) ? 2 : 1));
  endfunction

  logic [CW_PER_CYCLE-1:0][RUN_MAX:1][INNER_N-1:0] window;  // bit n: positions n to n+k-1 saturated

  always_comb begin
    for (int w = 0; w < CW_PER_CYCLE; w++) begin
      window[w][1] = sat[w];
      for (int k = 2; k <= RUN_MAX; k++) begin
        window[w][k] = window[w][low_part(k)] & (window[w][k-low_part(k)] >> low_part(k));
      end
      for (int k = 1; k <= RUN_MAX; k++) begin
        any_in[w][k]  = |window[w][k];
        head_in[w][k] = window[w][k][0];
        tail_in[w][k] = window[w][k][INNER_N-k];
      end
    end
  end

  logic                      s1_valid_r;
  therm_t [CW_PER_CYCLE-1:0] s1_any_r;
  therm_t [CW_PER_CYCLE-1:0] s1_head_r;
  therm_t [CW_PER_CYCLE-1:0] s1_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_llr_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_llr_valid) begin
      s1_any_r  <= any_in;
      s1_head_r <= head_in;
      s1_tail_r <= tail_in;
    end
  end

  // MARKS
  function automatic logic [RUN_W-1:0] therm_count(input therm_t therm);
    logic [RUN_W-1:0] count;
    count = '0;
    for (int k = 1; k <= RUN_MAX; k++) count += RUN_W'(therm[k]);
    return count;
  endfunction

  logic run_on;  // n_burst 1 to 15
  logic mark_all;  // n_burst 0
  logic [RUN_W-1:0] run_len;
  logic [RUN_W-1:0] head_len[CW_PER_CYCLE];
  logic [RUN_W-1:0] tail_len[CW_PER_CYCLE];
  logic [RUN_W-1:0] prev_tail_r;  // end run of the last word's codeword 3
  logic [CW_PER_CYCLE-1:0] run_hit;
  logic [RUN_MAX:0] any_from_zero[CW_PER_CYCLE];  // bit 0 set, so every n_burst indexes it
  logic [CW_PER_CYCLE-2:0] join_inner;  // codewords w and w+1
  logic join_prev;
  entry_t entry_in;

  function automatic logic joins(input logic [RUN_W-1:0] tail, input logic [RUN_W-1:0] head,
                                 input logic [RUN_W-1:0] length);
    return tail != '0 && head != '0 && {1'b0, tail} + {1'b0, head} >= {1'b0, length};
  endfunction

  assign mark_all = i_n_burst == '0;
  assign run_on   = !mark_all && i_n_burst <= UNSAT_W'(RUN_MAX);
  assign run_len  = RUN_W'(i_n_burst);

  always_comb begin
    for (int w = 0; w < CW_PER_CYCLE; w++) begin
      head_len[w] = therm_count(s1_head_r[w]);
      tail_len[w] = therm_count(s1_tail_r[w]);
      any_from_zero[w] = {s1_any_r[w], 1'b1};
      run_hit[w] = run_on && any_from_zero[w][run_len];
    end
    for (int w = 0; w < CW_PER_CYCLE - 1; w++) begin
      join_inner[w] = run_on && joins(tail_len[w], head_len[w+1], run_len);
    end
    join_prev = run_on && joins(prev_tail_r, head_len[0], run_len);

    entry_in.join_prev = join_prev;
    entry_in.starts = run_on && s1_head_r[0][1];
    entry_in.ends = run_on && s1_tail_r[CW_PER_CYCLE-1][1];
    for (int w = 0; w < CW_PER_CYCLE; w++) begin
      entry_in.mark[w] = mark_all || run_hit[w];
      if (w > 0) entry_in.mark[w] |= join_inner[w-1];
      if (w < CW_PER_CYCLE - 1) entry_in.mark[w] |= join_inner[w];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prev_tail_r <= '0;
    else if (s1_valid_r) prev_tail_r <= tail_len[CW_PER_CYCLE-1];
  end

  // BURST QUEUE
  // The decoder keeps word order and loses words only under the same reset, so the oldest
  // entry always belongs to the word it delivers, whatever its latency.
  entry_t           queue_r    [DEPTH];
  logic   [PTR_W:0] wr_ptr_r;
  logic   [PTR_W:0] rd_ptr_r;
  logic   [PTR_W:0] level;
  entry_t           head_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (s1_valid_r) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (i_pop) rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) queue_r[wr_ptr_r[PTR_W-1:0]] <= entry_in;
  end

  assign level      = wr_ptr_r - rd_ptr_r;
  assign head_entry = queue_r[rd_ptr_r[PTR_W-1:0]];
  assign o_mark     = head_entry.mark;
  assign o_join     = head_entry.join_prev;
  assign o_starts   = head_entry.starts;
  assign o_ends     = head_entry.ends;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_llr_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_llr_valid))
  else $error("burst input valid unknown");

  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> level != '0)
  else $error("decoded word without a burst entry");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && !i_pop |-> level != (PTR_W + 1)'(DEPTH))
  else $error("burst queue overflow");
`endif

endmodule
