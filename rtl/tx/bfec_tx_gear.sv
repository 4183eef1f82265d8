// Gearbox from payload beats to row pairs of information bits, with the header.
module bfec_tx_gear
  import bfec_pkg::*;
  import bfec_tx_pkg::*;
#(
    parameter int unsigned CREDITS = 8  // row pairs that fit downstream of the gearbox
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_valid,
    output logic                    o_take,
    input  logic       [AXIS_W-1:0] i_beat,
    input  logic                    i_first,
    input  frame_hdr_t              i_hdr,

    input logic i_credit,  // one row pair has left the path

    output logic       o_valid,
    output pair_tag_t  o_tag,
    output info_pair_t o_info    // header and scrambled payload, outer parity columns zero
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned OFF_W = $clog2(AXIS_W);
  localparam int unsigned END_W = OFF_W + 1;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned PAR_COL = OUTER_PAR_COL;

  // BEAT WINDOW
  // The window holds the beat with the next unread bit in slot 0 and the following beat in
  // slot 1. A row pair never spans more than two beats.
  logic       [    AXIS_W-1:0] slot_r                               [SLOTS];
  logic       [SLOT_CNT_W-1:0] slot_cnt_r;
  logic       [     OFF_W-1:0] off_r;  // first unread bit in slot 0
  logic       [    PAIR_W-1:0] pair_r;
  frame_hdr_t                  hdr_r;
  logic       [  CREDIT_W-1:0] credit_r;

  logic       [     END_W-1:0] need;
  logic       [     END_W-1:0] pair_end;
  logic                        spans;
  logic                        last_pair;
  logic                        issue;
  logic       [SLOT_CNT_W-1:0] retire;
  logic       [SLOT_CNT_W-1:0] kept;

  assign last_pair = pair_r == PAIR_W'(PAIRS - 1);

  always_comb begin
    if (pair_r == '0) need = END_W'(PAIR_BITS_HDR);
    else if (pair_r[$clog2(PAIRS_PER_CW)-1:0] == '1) need = END_W'(PAIR_BITS_PAR);
    else need = END_W'(PAIR_BITS);
  end

  assign pair_end = END_W'(off_r) + need;
  assign spans = pair_end > END_W'(AXIS_W);
  assign issue = slot_cnt_r != 0 && (!spans || slot_cnt_r == 2) && credit_r != 0;

  // The last pair of a frame also retires the final short beat.
  always_comb begin
    if (!issue) retire = SLOT_CNT_W'(0);
    else if (last_pair) retire = SLOT_CNT_W'(2);
    else if (pair_end >= END_W'(AXIS_W)) retire = SLOT_CNT_W'(1);
    else retire = SLOT_CNT_W'(0);
  end

  assign kept   = slot_cnt_r - retire;
  assign o_take = i_valid && kept < SLOT_CNT_W'(SLOTS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_cnt_r <= '0;
      off_r      <= '0;
      pair_r     <= '0;
    end else begin
      slot_cnt_r <= kept + SLOT_CNT_W'(o_take);
      if (issue) begin
        pair_r <= pair_r + 1'b1;
        if (last_pair) off_r <= '0;
        else off_r <= pair_end[OFF_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire == SLOT_CNT_W'(1) && slot_cnt_r == SLOT_CNT_W'(2)) slot_r[0] <= slot_r[1];
    if (o_take) begin
      if (kept == SLOT_CNT_W'(0)) slot_r[0] <= i_beat;
      else slot_r[1] <= i_beat;
    end
    if (o_take && i_first) hdr_r <= i_hdr;
  end

  // CREDITS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credit_r <= CREDIT_W'(CREDITS);
    else credit_r <= credit_r - CREDIT_W'(issue) + CREDIT_W'(i_credit);
  end

  // COARSE SHIFT
  // The shift is split at 32 bits over two stages, which keeps the select fan-out of each
  // stage behind five multiplexer levels.
  localparam int unsigned FINE_W = 5;
  localparam int unsigned COARSE_BITS = PAIR_BITS + (1 << FINE_W) - 1;

  logic                          coarse_valid_r;
  pair_tag_t                     coarse_tag_r;
  frame_hdr_t                    coarse_hdr_r;
  logic       [      FINE_W-1:0] coarse_fine_r;
  logic       [ COARSE_BITS-1:0] coarse_r;
  logic       [OFF_W-FINE_W-1:0] off_coarse;

  assign off_coarse = off_r[OFF_W-1:FINE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) coarse_valid_r <= 1'b0;
    else coarse_valid_r <= issue;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      coarse_tag_r.sos  <= hdr_r.sos;
      coarse_tag_r.pair <= pair_r;
      coarse_hdr_r      <= hdr_r;
      coarse_fine_r     <= off_r[FINE_W-1:0];
      coarse_r          <= COARSE_BITS'({slot_r[1], slot_r[0]} >> {off_coarse, FINE_W'(0)});
    end
  end

  // FINE SHIFT, HEADER AND ROW SPLIT
  logic       [PAIR_BITS-1:0] bits;
  logic       [ HDR_BITS-1:0] header;
  info_pair_t                 info;
  logic                       hdr_pair;
  logic                       par_pair;

  assign bits = PAIR_BITS'(coarse_r >> coarse_fine_r);
  assign hdr_pair = coarse_tag_r.pair == '0;
  assign par_pair = coarse_tag_r.pair[$clog2(PAIRS_PER_CW)-1:0] == '1;

  always_comb begin
    header = '0;
    header[AW_W-1:0] = ALIGN_WORD;
    header[HDR_MFC_LSB+:MFC_W] = coarse_hdr_r.mfc;
    header[HDR_STATUS_LSB+:STATUS_W] = coarse_hdr_r.status;
    header[HDR_START_LSB+:START_W] = coarse_hdr_r.sos ? START_PATTERN : '0;
  end

  always_comb begin
    if (hdr_pair) begin
      info[0] = {bits[ROW0_PAYLOAD-1:0], header};
      info[1] = bits[ROW0_PAYLOAD+:INFO_COLS];
    end else begin
      info[0] = bits[0+:INFO_COLS];
      info[1] = bits[INFO_COLS+:INFO_COLS];
    end
    if (par_pair) info[1][INFO_COLS-1:PAR_COL] = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= coarse_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (coarse_valid_r) begin
      o_tag  <= coarse_tag_r;
      o_info <= info;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic frame_closed;

  assign frame_closed = kept == '0 && (issue ? last_pair : pair_r == '0);

  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> i_first == frame_closed)
  else $error("first beat of a frame out of place");

  a_frame_ends_on_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && last_pair |-> pair_end == END_W'(AXIS_W + LAST_BEAT_BITS))
  else $error("frame does not end at the last payload bit");

  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_cnt_r <= SLOT_CNT_W'(SLOTS) && retire <= slot_cnt_r)
  else $error("beat window out of range");

  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(credit_r == CREDIT_W'(CREDITS) && i_credit))
  else $error("credit returned that was never taken");
`endif

endmodule
