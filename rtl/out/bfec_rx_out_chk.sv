// Row-code consistency check of each block after outer correction.
module bfec_rx_out_chk
  import bfec_pkg::*;
  import bfec_rx_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // final row-code syndromes of every drained pair
    input logic                                       i_syn_valid,
    input logic [$clog2(PAIRS_PER_CW)-1:0]            i_syn_pair,   // pair within the codeword
    input logic [      ROWS_PER_CYCLE-1:0][SYN_W-1:0] i_syn,

    // corrections of a block, kept for the check of the next one
    input logic       i_prev_valid,
    input logic       i_prev_list,
    input prev_corr_t i_prev,

    // one codeword of the frame being checked
    input  logic                     i_job_valid,
    input  logic      [CW_IDX_W-1:0] i_job_cw,
    input  logic                     i_job_skip,
    input  logic                     i_job_list,
    input  own_corr_t [ OUTER_T-1:0] i_job_own,
    output logic                     o_job_ready,
    output logic                     o_idle,
    output logic                     o_set_done,
    output logic                     o_set_fail
);

  localparam int unsigned LANE_SYN_W = CHK_LANES * SYN_W;
  localparam int unsigned STORE_ENTRIES = CHK_GROUPS * CHK_STEPS;
  localparam int unsigned STORE_IDX_W = $clog2(STORE_ENTRIES);
  localparam int unsigned PREV_CNT_W = $clog2(PREV_ENTRIES + 1);
  localparam int unsigned PAIR_IN_CW_W = $clog2(PAIRS_PER_CW);
  localparam logic [CW_IDX_W-1:0] LAST_CW = CW_IDX_W'(OUTER_CW - 1);

  // SYNDROME GROUPS
  // Each codeword's 32 row syndromes wait here for its outer result. Entry (group, step)
  // holds codes 4 * step .. 4 * step + 3 of the codeword.
  logic [STORE_ENTRIES-1:0][LANE_SYN_W-1:0] store_r;  // registers, not a memory
  logic [CHK_GROUP_W:0] wr_group_r;
  logic [CHK_GROUP_W:0] rd_group_r;
  logic [PAIR_IN_CW_W-1:0] pair_in_cw;
  logic [STORE_IDX_W-1:0] wr_entry;

  assign pair_in_cw = i_syn_pair;
  assign wr_entry   = {wr_group_r[CHK_GROUP_W-1:0], pair_in_cw[PAIR_IN_CW_W-1:1]};

  always_ff @(posedge i_clk) begin
    if (i_syn_valid) store_r[wr_entry][pair_in_cw[0]*2*SYN_W+:2*SYN_W] <= i_syn;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_group_r <= '0;
    else if (i_syn_valid && pair_in_cw == PAIR_IN_CW_W'(PAIRS_PER_CW - 1))
      wr_group_r <= wr_group_r + 1'b1;
  end

  // PREVIOUS-BLOCK CORRECTIONS
  logic [1:0][PREV_ENTRIES-1:0] list_valid_r;
  prev_corr_t [1:0][PREV_ENTRIES-1:0] list_r;
  logic [1:0][PREV_CNT_W-1:0] list_count_r;
  logic clear;
  logic clear_list;

  always_ff @(posedge i_clk) begin
    if (i_prev_valid) list_r[i_prev_list][list_count_r[i_prev_list][PREV_IDX_W-1:0]] <= i_prev;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
      list_count_r <= '0;
    end else begin
      if (clear) begin
        list_valid_r[clear_list] <= '0;
        list_count_r[clear_list] <= '0;
      end
      if (i_prev_valid) begin
        list_valid_r[i_prev_list][list_count_r[i_prev_list][PREV_IDX_W-1:0]] <= 1'b1;
        list_count_r[i_prev_list] <= list_count_r[i_prev_list] + 1'b1;
      end
    end
  end

  // JOB SEQUENCE
  // Accept, then eight steps of four codes each: step t matches and reads, and one
  // cycle later its four syndromes are reduced and tested.
  logic active_r;
  logic sweep_r;
  logic [CHK_STEP_W-1:0] step_r;
  logic [CW_IDX_W-1:0] job_cw_r;
  logic job_skip_r;
  logic job_list_r;
  own_corr_t [OUTER_T-1:0] own_r;
  logic [PREV_ENTRIES-1:0] in_group_r;
  logic accept;
  logic sweep_end;
  logic reduce_r;
  logic reduce_end_r;
  logic reduce_end;

  assign accept = i_job_valid && !active_r;
  assign sweep_end = sweep_r && step_r == CHK_STEP_W'(CHK_STEPS - 1);
  assign o_job_ready = !active_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      job_cw_r   <= i_job_cw;
      job_skip_r <= i_job_skip;
      job_list_r <= i_job_list;
      own_r      <= i_job_own;
      for (int e = 0; e < int'(PREV_ENTRIES); e++) begin
        in_group_r[e] <= list_valid_r[i_job_list][e] && list_r[i_job_list][e].group == i_job_cw;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      sweep_r <= 1'b0;
      step_r <= '0;
      rd_group_r <= '0;
    end else begin
      if (accept) begin
        active_r <= 1'b1;
        sweep_r  <= 1'b1;
        step_r   <= '0;
      end else if (sweep_end) begin
        sweep_r <= 1'b0;
        rd_group_r <= rd_group_r + 1'b1;
      end else if (sweep_r) begin
        step_r <= step_r + 1'b1;
      end
      if (reduce_end) active_r <= 1'b0;
    end
  end

  // STEP: MATCH AND READ
  logic [CHK_LANES-1:0][PREV_ENTRIES-1:0] prev_hit_r;
  logic [CHK_LANES-1:0][OUTER_T-1:0] own_hit_r;
  logic [CHK_LANES-1:0][SYN_W-1:0] syn_r;

  assign reduce_end = reduce_r && reduce_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reduce_r <= 1'b0;
      reduce_end_r <= 1'b0;
    end else begin
      reduce_r <= sweep_r;
      reduce_end_r <= sweep_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep_r) begin
      syn_r <= store_r[{rd_group_r[CHK_GROUP_W-1:0], step_r}];
      for (int s = 0; s < int'(CHK_LANES); s++) begin
        for (int e = 0; e < int'(PREV_ENTRIES); e++) begin
          prev_hit_r[s][e] <= in_group_r[e] && list_r[job_list_r][e].code == {step_r, 2'(s)};
        end
        for (int k = 0; k < int'(OUTER_T); k++) begin
          own_hit_r[s][k] <= own_r[k].valid && own_r[k].row == {step_r, 2'(s)};
        end
      end
    end
  end

  // STEP: REDUCE AND TEST
  logic [CHK_LANES-1:0][SYN_W-1:0] lane_value;
  logic [CHK_LANES-1:0] nonzero;
  logic fail_r;

  always_comb begin
    for (int s = 0; s < int'(CHK_LANES); s++) begin
      lane_value[s] = syn_r[s];
      for (int e = 0; e < int'(PREV_ENTRIES); e++) begin
        lane_value[s] ^= list_r[job_list_r][e].h & {SYN_W{prev_hit_r[s][e]}};
      end
      for (int k = 0; k < int'(OUTER_T); k++) begin
        lane_value[s] ^= own_r[k].h & {SYN_W{own_hit_r[s][k]}};
      end
      nonzero[s] = lane_value[s] != '0;
    end
  end

  assign clear = reduce_end && job_cw_r == LAST_CW;
  assign clear_list = job_list_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r <= 1'b0;
      o_set_done <= 1'b0;
      o_set_fail <= 1'b0;
    end else begin
      o_set_done <= clear;
      o_set_fail <= clear && (fail_r || (reduce_r && !job_skip_r && nonzero != '0));
      if (clear) fail_r <= 1'b0;
      else if (reduce_r && !job_skip_r && nonzero != '0) fail_r <= 1'b1;
    end
  end

  assign o_idle = !active_r && !o_set_done;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_group_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_syn_valid && pair_in_cw == '0 |-> wr_group_r - rd_group_r < (CHK_GROUP_W + 1)'(CHK_GROUPS))
  else $error("syndrome groups overflow: outer results arrive too late");
  a_job_has_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> wr_group_r != rd_group_r)
  else $error("check job before its syndromes were drained");
  a_list_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prev_valid |-> list_count_r[i_prev_list] < PREV_CNT_W'(PREV_ENTRIES))
  else $error("more corrections than one block can carry");
  a_append_while_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear && i_prev_valid |-> i_prev_list != clear_list)
  else $error("append to a list being cleared");
  a_job_list_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && i_prev_valid |-> i_prev_list != job_list_r)
  else $error("append to the list under check");
`endif

endmodule
