// Payload intake: skid buffer, packet length repair and scrambler, one beat a cycle.
module bfec_tx_feed
  import bfec_pkg::*;
  import bfec_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,   // the path is out of reset, handshakes allowed

    input logic [STATUS_W-1:0] i_tx_status,

    input  logic                   i_tvalid,
    output logic                   o_tready,
    input  logic [     AXIS_W-1:0] i_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_tkeep,
    input  logic                   i_tlast,

    output logic                    o_valid,
    input  logic                    i_take,
    output logic       [AXIS_W-1:0] o_beat,   // scrambled payload
    output logic                    o_first,  // beat 0 of a frame, o_hdr valid
    output frame_hdr_t              o_hdr,

    output logic o_ev_len_short,
    output logic o_ev_len_long
);

  localparam int unsigned SKID = 2;
  localparam int unsigned CNT_W = $clog2(SKID + 1);

  localparam prbs_out_t PRBS_OUT = prbs_out_table();
  localparam prbs_adv_t PRBS_ADV = prbs_adv_table();

  typedef struct packed {
    logic [AXIS_W-1:0]   data;
    logic                last;
    logic [STATUS_W-1:0] status;
  } in_beat_t;

  typedef enum logic [1:0] {
    ST_PASS,  // beats come from the packet
    ST_PAD,   // the packet ended early, zero beats fill the frame
    ST_DROP   // the frame is full, beats up to tlast are dropped
  } feed_state_e;

  // SKID BUFFER
  // Bytes with tkeep low are taken as zero.
  in_beat_t              skid_r       [SKID];
  logic                  skid_wr_r;
  logic                  skid_rd_r;
  logic     [ CNT_W-1:0] skid_cnt_r;
  logic     [ CNT_W-1:0] skid_cnt_nxt;
  logic                  tready_r;
  logic                  push;
  logic                  pop;
  logic     [AXIS_W-1:0] keep_mask;
  in_beat_t              head;

  always_comb begin
    for (int b = 0; b < AXIS_KEEP_W; b++) keep_mask[8*b+:8] = {8{i_tkeep[b]}};
  end

  assign o_tready = tready_r && i_live;
  assign push = i_tvalid && o_tready;
  assign head = skid_r[skid_rd_r];
  assign skid_cnt_nxt = skid_cnt_r + push - pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_wr_r  <= 1'b0;
      skid_rd_r  <= 1'b0;
      skid_cnt_r <= '0;
      tready_r   <= 1'b0;
    end else begin
      if (push) skid_wr_r <= !skid_wr_r;
      if (pop) skid_rd_r <= !skid_rd_r;
      skid_cnt_r <= skid_cnt_nxt;
      tready_r   <= skid_cnt_nxt < CNT_W'(SKID);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      skid_r[skid_wr_r].data   <= i_tdata & keep_mask;
      skid_r[skid_wr_r].last   <= i_tlast;
      skid_r[skid_wr_r].status <= i_tx_status;
    end
  end

  // PACKET TO FRAME
  feed_state_e              state_r;
  logic        [BEAT_W-1:0] beat_r;  // next beat of the frame
  logic        [ MFC_W-1:0] mfc_r;
  logic                     sos_r;  // the next frame opens a stream
  logic        [PRBS_W-1:0] prbs_r;  // scrambler state at the next beat
  logic                     out_free;
  logic                     emit;
  logic                     frame_end;
  logic                     pkt_end;
  logic        [AXIS_W-1:0] payload;
  logic        [AXIS_W-1:0] prbs_word;
  logic        [PRBS_W-1:0] prbs_adv;

  assign out_free = !o_valid || i_take;
  assign pop = (skid_cnt_r != 0) && (state_r == ST_DROP || (state_r == ST_PASS && out_free));
  assign emit = out_free && ((state_r == ST_PASS && skid_cnt_r != 0) || state_r == ST_PAD);
  assign frame_end = beat_r == BEAT_W'(LAST_BEAT);
  assign pkt_end = pop && head.last;
  assign payload = (state_r == ST_PASS) ? head.data : '0;

  always_comb begin
    for (int n = 0; n < AXIS_W; n++) prbs_word[n] = ^(prbs_r & PRBS_OUT[n]);
    for (int i = 0; i < PRBS_W; i++) prbs_adv[i] = ^(prbs_r & PRBS_ADV[i]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_PASS;
      beat_r  <= '0;
      mfc_r   <= '0;
      sos_r   <= 1'b1;
      prbs_r  <= prbs_seed('0);
    end else begin
      if (emit) begin
        if (frame_end) begin
          beat_r <= '0;
          mfc_r  <= mfc_r + 1'b1;
          sos_r  <= 1'b0;
          prbs_r <= prbs_seed(mfc_r + 1'b1);
        end else begin
          beat_r <= beat_r + 1'b1;
          prbs_r <= prbs_adv;
        end
      end

      case (state_r)
        ST_PASS: begin
          if (emit && frame_end && !head.last) state_r <= ST_DROP;
          else if (emit && !frame_end && head.last) state_r <= ST_PAD;
        end
        ST_PAD: begin
          if (emit && frame_end) state_r <= ST_PASS;
        end
        ST_DROP: begin
          if (pkt_end) state_r <= ST_PASS;
        end
        default: state_r <= ST_PASS;
      endcase
    end
  end

  // OUTPUT BEAT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (out_free) begin
      o_valid <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      o_beat       <= payload ^ prbs_word;
      o_first      <= beat_r == '0;
      o_hdr.sos    <= sos_r;
      o_hdr.mfc    <= mfc_r;
      o_hdr.status <= head.status;
    end
  end

  // LENGTH EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ev_len_short <= 1'b0;
      o_ev_len_long  <= 1'b0;
    end else begin
      o_ev_len_short <= state_r == ST_PASS && emit && !frame_end && head.last;
      o_ev_len_long  <= state_r == ST_PASS && emit && frame_end && !head.last;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The source may withdraw a beat only across a reset of the path.
  a_tvalid_held :
  assert property (@(posedge i_clk) i_live && i_tvalid && !o_tready ##1 i_live |-> i_tvalid)
  else $error("tvalid dropped before tready");

  a_tdata_held :
  assert property (@(posedge i_clk) i_live && i_tvalid && !o_tready ##1 i_live |-> $stable(
      {i_tdata, i_tkeep, i_tlast}
  ))
  else $error("payload beat changed while waiting");

  a_skid_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_cnt_r <= CNT_W'(SKID) && !(push && skid_cnt_r == CNT_W'(SKID)) && !(pop && skid_cnt_r == 0))
  else $error("skid buffer overflow or underflow");

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_live |-> !o_tready)
  else $error("payload accepted in reset");

  a_out_held :
  assert property (@(posedge i_clk) i_rst_n && o_valid && !i_take |=> o_valid && $stable(
      {o_beat, o_first, o_hdr}
  ))
  else $error("beat changed before it was taken");

  a_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_r <= BEAT_W'(LAST_BEAT))
  else $error("beat index out of range");

  a_pad_not_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_PAD |-> beat_r != '0)
  else $error("padding at the first beat of a frame");
`endif

endmodule
