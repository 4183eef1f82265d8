// Outer corrections, descrambling and the AXI4-Stream master of the receive output.
module bfec_rx_out_axi
  import bfec_pkg::*;
  import bfec_rx_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_en,

    // beats from the buffer
    input  logic                   i_beat_valid,
    input  logic      [AXIS_W-1:0] i_beat_data,
    input  beat_tag_t              i_beat_tag,
    output logic                   o_beat_pop,

    // frame of the beat at the head
    input  logic [PRBS_W-1:0] i_frame_seed,
    input  logic              i_frame_uncorr,
    output logic              o_frame_end,

    // payload corrections, one entry per codeword of accepted frames
    input logic     i_corr_valid,
    input cw_corr_t i_corr,

    // AXI4-Stream master
    output logic                   o_tvalid,
    input  logic                   i_tready,
    output logic [     AXIS_W-1:0] o_tdata,
    output logic [AXIS_KEEP_W-1:0] o_tkeep,
    output logic                   o_tlast,
    output logic                   o_tuser,

    output logic o_sent,
    output logic o_ev_frame_out,
    output logic o_ev_frame_uncorr
);

  localparam int unsigned CORR_PTR_W = $clog2(CORR_DEPTH);
  localparam int unsigned CORR_CNT_W = $clog2(CORR_DEPTH + 1);
  localparam logic [AXIS_W-1:0] LAST_MASK = {
    {(AXIS_W - LAST_BEAT_BITS) {1'b0}}, {LAST_BEAT_BITS{1'b1}}
  };
  localparam logic [AXIS_KEEP_W-1:0] LAST_KEEP = {
    {(AXIS_KEEP_W - LAST_KEEP_BYTES) {1'b0}}, {LAST_KEEP_BYTES{1'b1}}
  };

  logic rx_rst_n;

  assign rx_rst_n = i_rst_n && i_rx_en;

  // CORRECTION QUEUE
  cw_corr_t [CORR_DEPTH-1:0] corr_q_r;
  logic [CORR_PTR_W-1:0] corr_wr_r;
  logic [CORR_PTR_W-1:0] corr_rd_r;
  logic [CORR_PTR_W-1:0] corr_rd_next;
  logic [CORR_CNT_W-1:0] corr_count_r;
  cw_corr_t [1:0] corr_head;
  logic corr_pop;

  function automatic logic [CORR_PTR_W-1:0] corr_inc(input logic [CORR_PTR_W-1:0] ptr);
    return (ptr == CORR_PTR_W'(CORR_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign corr_rd_next = corr_inc(corr_rd_r);

  always_comb begin
    corr_head = {corr_q_r[0], corr_q_r[0]};
    for (int i = 1; i < int'(CORR_DEPTH); i++) begin
      if (corr_rd_r == CORR_PTR_W'(i)) corr_head[0] = corr_q_r[i];
      if (corr_rd_next == CORR_PTR_W'(i)) corr_head[1] = corr_q_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_corr_valid) corr_q_r[corr_wr_r] <= i_corr;
  end

  always_ff @(posedge i_clk) begin
    if (!rx_rst_n) begin
      corr_wr_r <= '0;
      corr_rd_r <= '0;
      corr_count_r <= '0;
    end else begin
      if (i_corr_valid) corr_wr_r <= corr_inc(corr_wr_r);
      if (corr_pop) corr_rd_r <= corr_rd_next;
      corr_count_r <= corr_count_r + CORR_CNT_W'(i_corr_valid) - CORR_CNT_W'(corr_pop);
    end
  end

  // BEAT PROCESSING
  // A beat straddles at most two codewords, so the two oldest entries cover it.
  logic tvalid_r;
  logic out_free;
  logic take;
  logic close;
  logic [PRBS_W-1:0] prbs_r;
  logic [PRBS_W-1:0] prbs_cur;
  logic [AXIS_W-1:0] prbs_mask;
  logic [AXIS_W-1:0] corr_mask;
  logic [1:0] head_live;
  logic pkt_open_r;
  logic abort_r;
  logic live_r;

  assign out_free = !tvalid_r || i_tready;
  assign close = out_free && (abort_r || (!i_rx_en && pkt_open_r));
  assign take = out_free && i_rx_en && !abort_r && i_beat_valid;
  assign o_beat_pop = take;
  assign o_frame_end = take && i_beat_tag.last;
  assign head_live = {corr_count_r > CORR_CNT_W'(1), corr_count_r != '0};
  assign corr_pop = take && head_live[0] && i_beat_tag.idx == CW_LAST_BEAT[corr_head[0].cw];

  assign prbs_cur = (i_beat_tag.idx == '0) ? i_frame_seed : prbs_r;
  assign prbs_mask = prbs_beat(prbs_cur) & (i_beat_tag.last ? LAST_MASK : '1);

  always_comb begin
    corr_mask = '0;
    for (int e = 0; e < 2; e++) begin
      for (int j = 0; j < int'(OUTER_T); j++) begin
        if (head_live[e] && corr_head[e].corr[j].valid && corr_head[e].corr[j].beat == i_beat_tag.idx) begin
          corr_mask = corr_mask | (AXIS_W'(1) << corr_head[e].corr[j].bit_idx);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rx_rst_n) prbs_r <= '0;
    else if (take) prbs_r <= prbs_next(prbs_cur);
  end

  // OUTPUT REGISTER AND CLOSE-OUT
  // A packet already offered cannot be withdrawn, so when the receive path stops
  // mid-packet the held beat completes and a flagged empty tlast beat follows it.
  logic [AXIS_W-1:0] tdata_r;
  logic [AXIS_KEEP_W-1:0] tkeep_r;
  logic tlast_r;
  logic tuser_r;
  logic handshake;

  assign handshake = tvalid_r && i_tready;

  always_ff @(posedge i_clk) begin
    if (take) tdata_r <= i_beat_data ^ prbs_mask ^ corr_mask;
    else if (close) tdata_r <= '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
      tkeep_r <= '0;
      tlast_r <= 1'b0;
      tuser_r <= 1'b0;
      pkt_open_r <= 1'b0;
      abort_r <= 1'b0;
      live_r <= 1'b0;
    end else begin
      if (close) begin
        tvalid_r <= 1'b1;
        tkeep_r <= '1;
        tlast_r <= 1'b1;
        tuser_r <= 1'b1;
        pkt_open_r <= 1'b0;
        abort_r <= 1'b0;
        live_r <= 1'b0;
      end else if (take) begin
        tvalid_r <= 1'b1;
        tkeep_r <= i_beat_tag.last ? LAST_KEEP : '1;
        tlast_r <= i_beat_tag.last;
        tuser_r <= i_beat_tag.last && i_frame_uncorr;
        pkt_open_r <= !i_beat_tag.last;
        live_r <= 1'b1;
      end else begin
        if (i_tready) tvalid_r <= 1'b0;
        if (!i_rx_en && pkt_open_r) abort_r <= 1'b1;
        if (!i_rx_en) live_r <= 1'b0;
      end
    end
  end

  assign o_tvalid = tvalid_r;
  assign o_tdata  = tdata_r;
  assign o_tkeep  = tkeep_r;
  assign o_tlast  = tlast_r;
  assign o_tuser  = tuser_r;
  assign o_sent   = handshake && live_r && i_rx_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ev_frame_out <= 1'b0;
      o_ev_frame_uncorr <= 1'b0;
    end else begin
      o_ev_frame_out <= handshake && tlast_r;
      o_ev_frame_uncorr <= handshake && tlast_r && tuser_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Antecedents that reach into the next cycle also sample the reset, because disable iff
  // misses a reset that is low for a single cycle.
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && tvalid_r && !i_tready |=> tvalid_r)
  else $error("tvalid dropped before the handshake");
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && tvalid_r && !i_tready |=> $stable(
      {tdata_r, tkeep_r, tlast_r, tuser_r}
  ))
  else $error("beat changed before the handshake");
  a_corr_overflow :
  assert property (@(posedge i_clk) disable iff (!rx_rst_n)
    i_corr_valid |-> corr_count_r < CORR_CNT_W'(CORR_DEPTH) || corr_pop)
  else $error("correction queue overflow");
  a_corr_present :
  assert property (@(posedge i_clk) disable iff (!rx_rst_n)
    take |-> head_live[0] && i_beat_tag.idx <= CW_LAST_BEAT[corr_head[0].cw])
  else $error("beat taken before the corrections of its codeword");
  a_closed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_rx_en && !pkt_open_r && !abort_r && !(tvalid_r && !i_tready) |=> !tvalid_r)
  else $error("beat offered while the receive path is held in reset");
  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {tvalid_r, tlast_r, tuser_r}
  ))
  else $error("unknown AXI control");
`endif

endmodule
