// Bradawl-FEC top: receive path, transmit path and register port on one clock.
module bfec_top
  import bfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // LLR input, no ready
    input logic             i_llr_valid,
    input llr_t [LANES-1:0] i_llr,

    // RX AXI4-Stream master
    output logic                   o_rx_tvalid,
    input  logic                   i_rx_tready,
    output logic [     AXIS_W-1:0] o_rx_tdata,
    output logic [AXIS_KEEP_W-1:0] o_rx_tkeep,
    output logic                   o_rx_tlast,
    output logic                   o_rx_tuser,

    // TX AXI4-Stream slave
    input  logic                   i_tx_tvalid,
    output logic                   o_tx_tready,
    input  logic [     AXIS_W-1:0] i_tx_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_tx_tkeep,
    input  logic                   i_tx_tlast,

    // TX line output
    output logic             o_line_valid,
    input  logic             i_line_ready,
    output logic [LANES-1:0] o_line_bits,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    output logic o_irq
);

  // CONFIGURATION
  rx_cfg_t                rx_cfg;
  logic                   rx_en_nxt;
  logic                   tx_en;
  logic    [STATUS_W-1:0] tx_status;
  logic                   tx_ev_frame;
  logic                   tx_ev_len_short;
  logic                   tx_ev_len_long;

  // RESET
  // The receive units take registered copies of their reset, one per unit and, for the window,
  // one per part and decoder, so that each tree starts at its own flop. The LLR port still
  // accepts a word in exactly the cycles with i_rst_n high and RX_EN set, because the word
  // waits one cycle in the input register and meets the framer in the cycle its reset has
  // caught up.
  localparam int unsigned RX_FRAMER = 0;
  localparam int unsigned RX_LDPC = 1;
  localparam int unsigned RX_HANDOFF = 2;
  localparam int unsigned RX_OUTER = 3;
  localparam int unsigned RX_WINDOW = 4;  // first of WIN_RST_COPIES
  localparam int unsigned RX_COPIES = RX_WINDOW + WIN_RST_COPIES;

  logic rx_run;  // the LLR port accepts a word
  (* keep *) logic [RX_COPIES-1:0] rx_rst_n_r;
  (* keep *) logic out_rst_n_r;
  (* keep *) logic out_rx_en_r;

  assign rx_run = i_rst_n && rx_cfg.rx_en;

  // The output stage follows RX_EN from the register's next value, so it closes an open packet
  // in the same cycle as the register reads 0, and only i_rst_n reaches it a cycle late.
  always_ff @(posedge i_clk) begin
    rx_rst_n_r  <= {RX_COPIES{rx_run}};
    out_rst_n_r <= i_rst_n;
    out_rx_en_r <= rx_en_nxt;
  end

  // LLR INPUT REGISTER
  // The word loads every cycle, because the framer reads it only with its valid, which keeps
  // i_llr_valid off the enables of 5,760 flops.
  logic             llr_valid_r;
  llr_t [LANES-1:0] llr_r;

  always_ff @(posedge i_clk) begin
    llr_valid_r <= rx_run && i_llr_valid;
    llr_r       <= i_llr;
  end

  // FRAMER
  logic fr_valid;
  word_tag_t fr_tag;
  logic fr_eos;
  llr_t [LANES-1:0] fr_llr;
  logic fr_locked;
  logic fr_inverted;
  logic fr_ev_lock;
  logic fr_ev_loss;
  logic fr_ev_slip;

  bfec_framer u_framer (
      .i_clk(i_clk),
      .i_rst_n(rx_rst_n_r[RX_FRAMER]),
      .i_cfg(rx_cfg),
      .i_valid(llr_valid_r),
      .i_llr(llr_r),
      .o_valid(fr_valid),
      .o_tag(fr_tag),
      .o_eos(fr_eos),
      .o_llr(fr_llr),
      .o_locked(fr_locked),
      .o_inverted(fr_inverted),
      .o_ev_lock(fr_ev_lock),
      .o_ev_loss(fr_ev_loss),
      .o_ev_slip(fr_ev_slip)
  );

  // INNER DECODER
  logic ld_valid;
  word_tag_t ld_tag;
  logic ld_eos;
  ldpc_cw_t [CW_PER_CYCLE-1:0] ld_cw;

  bfec_ldpc_dec u_ldpc_dec (
      .i_clk(i_clk),
      .i_rst_n(rx_rst_n_r[RX_LDPC]),
      .i_valid(fr_valid),
      .i_tag(fr_tag),
      .i_eos(fr_eos),
      .i_llr(fr_llr),
      .o_valid(ld_valid),
      .o_tag(ld_tag),
      .o_eos(ld_eos),
      .o_cw(ld_cw)
  );

  // HANDOFF
  logic [BLK_START_COPIES-1:0] ho_blk_start;
  blk_info_t ho_blk_info;
  logic [BLK_DONE_COPIES-1:0] ho_blk_done;
  logic ho_eos;
  logic ho_tile_valid;
  tile_wr_t ho_tile;
  logic [ROWS_PER_CYCLE-1:0] ho_rsyn_valid;
  row_syn_t [ROWS_PER_CYCLE-1:0] ho_rsyn;
  logic ho_csyn_valid;
  col_syn_t ho_csyn;
  logic [$clog2(CW_PER_CYCLE*INNER_K+1)-1:0] ho_ev_inner_corr;

  bfec_handoff u_handoff (
      .i_clk(i_clk),
      .i_rst_n(rx_rst_n_r[RX_HANDOFF]),
      .i_cfg(rx_cfg),
      .i_valid(ld_valid),
      .i_tag(ld_tag),
      .i_eos(ld_eos),
      .i_cw(ld_cw),
      .i_llr_valid(fr_valid),
      .i_llr(fr_llr),
      .o_blk_start(ho_blk_start),
      .o_blk_info(ho_blk_info),
      .o_blk_done(ho_blk_done),
      .o_eos(ho_eos),
      .o_tile_valid(ho_tile_valid),
      .o_tile(ho_tile),
      .o_rsyn_valid(ho_rsyn_valid),
      .o_rsyn(ho_rsyn),
      .o_csyn_valid(ho_csyn_valid),
      .o_csyn(ho_csyn),
      .o_ev_inner_corr(ho_ev_inner_corr)
  );

  // STAIRCASE WINDOW AND COMPONENT DECODERS
  logic sw_drain_valid;
  drain_t sw_drain;
  logic [$clog2(DECODERS*SC_T+1)-1:0] sw_ev_flips;
  logic [$clog2(DECODERS+1)-1:0] sw_ev_veto;
  logic [$clog2(DECODERS+1)-1:0] sw_ev_stale;
  logic [$clog2(DECODERS+1)-1:0] sw_ev_refused;
  logic sw_ev_unreplayed;

  bfec_sc_window u_sc_window (
      .i_clk(i_clk),
      .i_rst_n(rx_rst_n_r[RX_WINDOW+:WIN_RST_COPIES]),
      .i_blk_start(ho_blk_start),
      .i_blk_info(ho_blk_info),
      .i_blk_done(ho_blk_done),
      .i_eos(ho_eos),
      .i_tile_valid(ho_tile_valid),
      .i_tile(ho_tile),
      .i_rsyn_valid(ho_rsyn_valid),
      .i_rsyn(ho_rsyn),
      .i_csyn_valid(ho_csyn_valid),
      .i_csyn(ho_csyn),
      .o_drain_valid(sw_drain_valid),
      .o_drain(sw_drain),
      .o_ev_flips(sw_ev_flips),
      .o_ev_veto(sw_ev_veto),
      .o_ev_stale(sw_ev_stale),
      .o_ev_refused(sw_ev_refused),
      .o_ev_unreplayed(sw_ev_unreplayed)
  );

  // OUTER DECODER
  logic od_res_valid;
  outer_res_t od_res;

  bfec_outer_dec u_outer_dec (
      .i_clk(i_clk),
      .i_rst_n(rx_rst_n_r[RX_OUTER]),
      .i_valid(sw_drain_valid),
      .i_drain(sw_drain),
      .o_res_valid(od_res_valid),
      .o_res(od_res)
  );

  // OUTPUT STAGE
  logic [$clog2(OUTER_CW*OUTER_T+1)-1:0] ro_ev_outer_corr;
  logic ro_ev_frame_out;
  logic ro_ev_frame_uncorr;
  logic ro_ev_frame_drop;
  logic ro_ev_chk_fail;
  logic ro_ev_mfc_jump;
  logic [MFC_W-1:0] ro_hdr_mfc;
  logic [STATUS_W-1:0] ro_hdr_status;

  // The output stage keeps the global reset so that a packet already started when the
  // receive path is disabled can close with a flagged tlast beat. Its tvalid is closed in the
  // cycle its reset is applied. i_rx_tready reaches it ungated to keep the port path short.
  // In that cycle the stage is in reset, and the only register that still follows tready is
  // the beat data, which is not offered while tvalid is low.
  logic rx_tvalid;

  assign o_rx_tvalid = rx_tvalid && out_rst_n_r;

  bfec_rx_out u_rx_out (
      .i_clk(i_clk),
      .i_rst_n(out_rst_n_r),
      .i_rx_en(out_rx_en_r),
      .i_ram_en(i_rst_n),
      .i_drain_valid(sw_drain_valid),
      .i_drain(sw_drain),
      .i_res_valid(od_res_valid),
      .i_res(od_res),
      .o_tvalid(rx_tvalid),
      .i_tready(i_rx_tready),
      .o_tdata(o_rx_tdata),
      .o_tkeep(o_rx_tkeep),
      .o_tlast(o_rx_tlast),
      .o_tuser(o_rx_tuser),
      .o_ev_outer_corr(ro_ev_outer_corr),
      .o_ev_frame_out(ro_ev_frame_out),
      .o_ev_frame_uncorr(ro_ev_frame_uncorr),
      .o_ev_frame_drop(ro_ev_frame_drop),
      .o_ev_chk_fail(ro_ev_chk_fail),
      .o_ev_mfc_jump(ro_ev_mfc_jump),
      .o_hdr_mfc(ro_hdr_mfc),
      .o_hdr_status(ro_hdr_status)
  );

  // REGISTERS
  bfec_regs u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_pready(o_pready),
      .o_prdata(o_prdata),
      .o_pslverr(o_pslverr),
      .i_fr_locked(fr_locked),
      .i_fr_inverted(fr_inverted),
      .i_fr_ev_lock(fr_ev_lock),
      .i_fr_ev_loss(fr_ev_loss),
      .i_fr_ev_slip(fr_ev_slip),
      .i_ho_ev_inner_corr(ho_ev_inner_corr),
      .i_ho_ev_frame(ho_blk_done[BLK_DONE_PASS]),
      .i_sw_ev_flips(sw_ev_flips),
      .i_sw_ev_veto(sw_ev_veto),
      .i_sw_ev_stale(sw_ev_stale),
      .i_sw_ev_refused(sw_ev_refused),
      .i_sw_ev_unreplayed(sw_ev_unreplayed),
      .i_ro_ev_outer_corr(ro_ev_outer_corr),
      .i_ro_ev_frame_out(ro_ev_frame_out),
      .i_ro_ev_frame_uncorr(ro_ev_frame_uncorr),
      .i_ro_ev_frame_drop(ro_ev_frame_drop),
      .i_ro_ev_chk_fail(ro_ev_chk_fail),
      .i_ro_ev_mfc_jump(ro_ev_mfc_jump),
      .i_ro_hdr_mfc(ro_hdr_mfc),
      .i_ro_hdr_status(ro_hdr_status),
      .i_tx_ev_frame(tx_ev_frame),
      .i_tx_ev_len_short(tx_ev_len_short),
      .i_tx_ev_len_long(tx_ev_len_long),
      .o_rx_cfg(rx_cfg),
      .o_rx_en_nxt(rx_en_nxt),
      .o_tx_en(tx_en),
      .o_tx_status(tx_status),
      .o_irq(o_irq)
  );

  // TRANSMIT PATH
  bfec_tx u_tx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tx_en(tx_en),
      .i_tx_status(tx_status),
      .i_tx_tvalid(i_tx_tvalid),
      .o_tx_tready(o_tx_tready),
      .i_tx_tdata(i_tx_tdata),
      .i_tx_tkeep(i_tx_tkeep),
      .i_tx_tlast(i_tx_tlast),
      .o_line_valid(o_line_valid),
      .i_line_ready(i_line_ready),
      .o_line_bits(o_line_bits),
      .o_ev_frame(tx_ev_frame),
      .o_ev_len_short(tx_ev_len_short),
      .o_ev_len_long(tx_ev_len_long)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_llr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_llr_valid))
  else $error("LLR valid unknown");
  a_rx_resets_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_rst_n_r == '0 || rx_rst_n_r == '1)
  else $error("receive unit resets out of step");
  a_llr_not_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) llr_valid_r |-> rx_rst_n_r[RX_FRAMER])
  else $error("LLR word presented to the framer in reset");
  a_rx_closed_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_rst_n_r |-> !o_rx_tvalid)
  else $error("AXI beat offered while the output stage is in reset");
  a_rx_tvalid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_rx_tvalid))
  else $error("RX tvalid unknown");
`endif

endmodule
