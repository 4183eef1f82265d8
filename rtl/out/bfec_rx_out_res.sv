// Outer decoder results: correction placement, header and frame flags.
module bfec_rx_out_res
  import bfec_pkg::*;
  import bfec_rx_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frames entering the output stage, in drain order
    input logic                i_frame_valid,
    input logic                i_frame_keep,
    input logic                i_frame_skip,
    input logic [  SLOT_W-1:0] i_frame_slot,
    input logic [HDR_KEEP-1:0] i_frame_hdr,

    // outer decoder
    input logic       i_res_valid,
    input outer_res_t i_res,

    // consistency check
    output logic                      o_prev_valid,
    output logic                      o_prev_list,
    output prev_corr_t                o_prev,
    output logic                      o_job_valid,
    output logic       [CW_IDX_W-1:0] o_job_cw,
    output logic                      o_job_skip,
    output logic                      o_job_list,
    output own_corr_t  [ OUTER_T-1:0] o_job_own,
    input  logic                      i_job_ready,
    input  logic                      i_chk_idle,
    input  logic                      i_set_done,
    input  logic                      i_set_fail,

    // accepted frames
    output logic                     o_info_valid,
    output logic        [SLOT_W-1:0] o_info_slot,
    output frame_info_t              o_info,
    output logic                     o_corr_valid,
    output cw_corr_t                 o_corr,

    // events and header
    output logic [CORR_EV_W-1:0] o_ev_outer_corr,
    output logic                 o_ev_mfc_jump,
    output logic                 o_ev_chk_fail,
    output logic [    MFC_W-1:0] o_hdr_mfc,
    output logic [ STATUS_W-1:0] o_hdr_status
);

  localparam int unsigned STEP_W = 3;
  localparam logic [STEP_W-1:0] STEP_FINAL = STEP_W'(OUTER_T + 2);
  localparam int unsigned PROD_W = OUTER_POS_W + $clog2(DIV_COLS_MUL);
  localparam int unsigned RES_PTR_W = $clog2(RES_DEPTH);
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned HDR_IDX_W = $clog2(HDR_KEEP);

  typedef struct packed {
    logic keep;
    logic skip;
    logic [SLOT_W-1:0] slot;
    logic list;  // prev list that this frame's corrections fill
  } frame_desc_t;

  // FRAME DESCRIPTORS
  // A frame stays at the head until its check is finished, while the next one may drain.
  frame_desc_t [1:0] desc_r;
  logic desc_wr_r;
  logic desc_rd_r;
  logic [1:0] desc_count_r;
  logic desc_list_r;
  frame_desc_t head;
  logic [HDR_KEEP-1:0] hdr_r;
  logic hdr_pending_r;

  assign head = desc_r[desc_rd_r];

  always_ff @(posedge i_clk) begin
    if (i_frame_valid) begin
      desc_r[desc_wr_r] <= '{
          keep: i_frame_keep,
          skip: i_frame_skip,
          slot: i_frame_slot,
          list: desc_list_r
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wr_r <= 1'b0;
      desc_rd_r <= 1'b0;
      desc_count_r <= '0;
      desc_list_r <= 1'b0;
    end else begin
      if (i_frame_valid) begin
        desc_wr_r   <= !desc_wr_r;
        desc_list_r <= !desc_list_r;
      end
      if (i_set_done) desc_rd_r <= !desc_rd_r;
      desc_count_r <= desc_count_r + 2'(i_frame_valid) - 2'(i_set_done);
    end
  end

  // RESULT QUEUE
  outer_res_t [RES_DEPTH-1:0] res_q_r;
  logic [RES_PTR_W-1:0] res_wr_r;
  logic [RES_PTR_W-1:0] res_rd_r;
  logic [RES_CNT_W-1:0] res_count_r;
  outer_res_t res_head;
  logic start;

  assign res_head = res_q_r[res_rd_r];

  always_ff @(posedge i_clk) begin
    if (i_res_valid) res_q_r[res_wr_r] <= i_res;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_wr_r <= '0;
      res_rd_r <= '0;
      res_count_r <= '0;
    end else begin
      if (i_res_valid) res_wr_r <= res_wr_r + 1'b1;
      if (start) res_rd_r <= res_rd_r + 1'b1;
      res_count_r <= res_count_r + RES_CNT_W'(i_res_valid) - RES_CNT_W'(start);
    end
  end

  // UNPACK SEQUENCE
  // Corrections go through three stages one per cycle: row by reciprocal, column and
  // payload index, then syndrome columns. The first codeword of a frame waits until
  // the previous frame's check is done, because that frees the prev list it fills.
  outer_res_t cur_r;
  logic busy_r;
  logic [STEP_W-1:0] step_r;
  logic final_step;
  logic finish;

  assign start = !busy_r && res_count_r != '0 && desc_count_r != '0
      && (res_head.cw != '0 || (i_chk_idle && !i_set_done));
  assign final_step = busy_r && step_r == STEP_FINAL;
  assign finish = final_step && i_job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (start) begin
      busy_r <= 1'b1;
      step_r <= '0;
    end else if (finish) begin
      busy_r <= 1'b0;
    end else if (busy_r && !final_step) begin
      step_r <= step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) cur_r <= res_head;
  end

  // STAGE A: row within the codeword and payload offset
  logic a_valid_r;
  logic [CORR_IDX_W-1:0] a_k_r;
  logic [OUTER_POS_W-1:0] a_pos_r;
  logic [CW_ROW_W-1:0] a_row_r;
  logic [PAYLOAD_IDX_W-1:0] a_sum_r;
  logic a_go;
  logic [CORR_IDX_W-1:0] a_k;
  logic [OUTER_POS_W-1:0] a_pos;
  logic [PROD_W-1:0] a_prod;

  assign a_go = busy_r && step_r < STEP_W'(OUTER_T);
  assign a_k = step_r[CORR_IDX_W-1:0];
  assign a_pos = cur_r.pos[a_k];
  assign a_prod = PROD_W'(a_pos) * PROD_W'(DIV_COLS_MUL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_valid_r <= 1'b0;
    else a_valid_r <= a_go && !cur_r.fail && {1'b0, a_k} < cur_r.count;
  end

  always_ff @(posedge i_clk) begin
    if (a_go) begin
      a_k_r   <= a_k;
      a_pos_r <= a_pos;
      a_row_r <= CW_ROW_W'(a_prod >> DIV_COLS_SHIFT);
      a_sum_r <= PAYLOAD_IDX_W'(a_pos) + CW_START[cur_r.cw];
    end
  end

  // STAGE B: column, payload index and component-code exponents
  logic b_valid_r;
  logic [CORR_IDX_W-1:0] b_k_r;
  logic [CW_ROW_W-1:0] b_row_r;
  logic [INFO_COL_W-1:0] b_col_r;
  logic b_payload_r;
  logic [PAYLOAD_IDX_W-1:0] b_index_r;
  logic b_hdr_r;
  logic [HDR_IDX_W-1:0] b_hdr_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else b_valid_r <= a_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_k_r <= a_k_r;
      b_row_r <= a_row_r;
      b_col_r <= INFO_COL_W'(a_pos_r - OUTER_POS_W'(a_row_r) * OUTER_POS_W'(INFO_COLS));
      b_payload_r <= a_pos_r < OUTER_POS_W'(CW_PAYLOAD) && a_sum_r >= PAYLOAD_IDX_W'(HDR_BITS);
      b_index_r <= a_sum_r - PAYLOAD_IDX_W'(HDR_BITS);
      b_hdr_r <= cur_r.cw == '0 && a_pos_r < OUTER_POS_W'(HDR_KEEP);
      b_hdr_idx_r <= HDR_IDX_W'(a_pos_r);
    end
  end

  // STAGE C: syndrome columns and placement
  own_corr_t [OUTER_T-1:0] own_r;
  pay_corr_t [OUTER_T-1:0] pay_r;
  logic [SC_POS_W-1:0] e_own;
  logic [SC_POS_W-1:0] e_prev;

  // A correction sits at position 512 + column of its own row code and at position
  // row of the next block's code for its column.
  assign e_own  = SC_POS_W'(SC_N - COLS - 1) - SC_POS_W'(b_col_r);
  assign e_prev = SC_POS_W'(SC_N - 1) - SC_POS_W'({cur_r.cw, b_row_r});

  always_ff @(posedge i_clk) begin
    if (start) begin
      own_r <= '0;
      pay_r <= '0;
    end else if (b_valid_r) begin
      own_r[b_k_r] <= '{valid: 1'b1, row: b_row_r, h: sc_column(e_own)};
      pay_r[b_k_r] <= '{
          valid: b_payload_r,
          beat: b_index_r[PAYLOAD_IDX_W-1:BIT_IDX_W],
          bit_idx: b_index_r[BIT_IDX_W-1:0]
      };
    end
  end

  assign o_prev_valid = b_valid_r;
  assign o_prev_list = head.list;
  assign o_prev = '{
          group: b_col_r[INFO_COL_W-1:CW_ROW_W],
          code: b_col_r[CW_ROW_W-1:0],
          h: sc_column(e_prev)
      };

  // HEADER
  always_ff @(posedge i_clk) begin
    if (i_frame_valid) hdr_r <= i_frame_hdr;
    else if (b_valid_r && b_hdr_r) hdr_r <= hdr_r ^ (HDR_KEEP'(1) << b_hdr_idx_r);
  end

  // FRAME STATE
  logic have_mfc_r;
  logic [MFC_W-1:0] mfc_expect_r;
  logic [MFC_W-1:0] hdr_mfc;
  logic [MFC_W-1:0] mfc_used;
  logic [PRBS_W-1:0] seed_r;
  logic flag_fail_r;
  logic flag_many_r;
  logic flag_align_r;
  logic first_cw;
  logic uncorr;

  assign hdr_mfc  = hdr_r[HDR_MFC_LSB+:MFC_W];
  assign first_cw = cur_r.cw == '0;
  assign mfc_used = (cur_r.fail && have_mfc_r) ? mfc_expect_r : hdr_mfc;
  assign uncorr   = flag_fail_r || flag_align_r || i_set_fail || (head.skip && flag_many_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_mfc_r <= 1'b0;
      mfc_expect_r <= '0;
      seed_r <= '0;
      flag_fail_r <= 1'b0;
      flag_many_r <= 1'b0;
      flag_align_r <= 1'b0;
      hdr_pending_r <= 1'b0;
      o_hdr_mfc <= '0;
      o_hdr_status <= '0;
      o_ev_mfc_jump <= 1'b0;
    end else begin
      o_ev_mfc_jump <= 1'b0;
      if (i_frame_valid) hdr_pending_r <= 1'b1;
      if (finish) begin
        if (first_cw) begin
          have_mfc_r <= 1'b1;
          mfc_expect_r <= mfc_used + 1'b1;
          seed_r <= prbs_seed(mfc_used);
          hdr_pending_r <= 1'b0;
          flag_fail_r <= cur_r.fail;
          flag_many_r <= !cur_r.fail && cur_r.count > 3'(OUTER_T / 2);
          flag_align_r <= !cur_r.fail && hdr_r[AW_W-1:0] != ALIGN_WORD;
          if (!cur_r.fail) begin
            o_hdr_mfc <= hdr_mfc;
            o_hdr_status <= hdr_r[HDR_STATUS_LSB+:STATUS_W];
            o_ev_mfc_jump <= have_mfc_r && !head.skip && hdr_mfc != mfc_expect_r;
          end
        end else begin
          flag_fail_r <= flag_fail_r || cur_r.fail;
          flag_many_r <= flag_many_r || (!cur_r.fail && cur_r.count > 3'(OUTER_T / 2));
        end
      end
    end
  end

  // OUTPUTS
  assign o_job_valid = final_step;
  assign o_job_cw = cur_r.cw;
  assign o_job_skip = head.skip;
  assign o_job_list = !head.list;
  assign o_job_own = own_r;

  assign o_corr_valid = finish && head.keep;
  assign o_corr = '{cw: cur_r.cw, corr: pay_r};

  always_comb begin
    o_info_valid = head.keep && (finish || i_set_done);
    o_info_slot = head.slot;
    o_info = '{
        seed: first_cw ? prbs_seed(mfc_used) : seed_r,
        progress: {1'b0, cur_r.cw} + 1'b1,
        done: i_set_done,
        uncorr: i_set_done && uncorr
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ev_outer_corr <= '0;
      o_ev_chk_fail   <= 1'b0;
    end else begin
      o_ev_outer_corr <= (start && !res_head.fail) ? CORR_EV_W'(res_head.count) : '0;
      o_ev_chk_fail   <= i_set_done && i_set_fail;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_res_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid |-> res_count_r < RES_CNT_W'(RES_DEPTH) || start)
  else $error("result queue overflow");
  a_res_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid && !i_res.fail |-> i_res.count <= 3'(OUTER_T))
  else $error("more corrections than the outer code corrects");
  a_desc_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_valid |-> desc_count_r < 2'd2)
  else $error("a third frame entered before the oldest was checked");
  a_header_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_valid |-> !hdr_pending_r)
  else $error("header overwritten before its codeword result");
  logic [CW_IDX_W-1:0] cw_expect_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cw_expect_r <= '0;
    else if (start) cw_expect_r <= res_head.cw + 1'b1;
  end
  a_cw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> res_head.cw == cw_expect_r)
  else $error("outer results out of order");
  a_set_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set_done |-> !busy_r)
  else $error("check finished while a result of the frame is unpacked");
`endif

endmodule
