// APB4 register file with configuration, status, event counters, BER window and interrupts.
module bfec_regs
  import bfec_pkg::*;
  import bfec_regs_map_pkg::*;
#(
    localparam int unsigned INNER_CORR_W = $clog2(CW_PER_CYCLE * INNER_K + 1),
    localparam int unsigned FLIPS_W      = $clog2(DECODERS * SC_T + 1),
    localparam int unsigned DEC_EV_W     = $clog2(DECODERS + 1),
    localparam int unsigned OUTER_CORR_W = $clog2(OUTER_CW * OUTER_T + 1),
    localparam int unsigned STRB_W       = REG_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [REG_ADDR_W-1:0] i_paddr,
    input  logic [REG_DATA_W-1:0] i_pwdata,
    input  logic [    STRB_W-1:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [REG_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // framer
    input logic i_fr_locked,
    input logic i_fr_inverted,
    input logic i_fr_ev_lock,
    input logic i_fr_ev_loss,
    input logic i_fr_ev_slip,

    // handoff and staircase window, counts per cycle
    input logic [INNER_CORR_W-1:0] i_ho_ev_inner_corr,
    input logic                    i_ho_ev_frame,
    input logic [     FLIPS_W-1:0] i_sw_ev_flips,
    input logic [    DEC_EV_W-1:0] i_sw_ev_veto,
    input logic [    DEC_EV_W-1:0] i_sw_ev_stale,
    input logic [    DEC_EV_W-1:0] i_sw_ev_refused,
    input logic                    i_sw_ev_unreplayed,

    // output stage
    input logic [OUTER_CORR_W-1:0] i_ro_ev_outer_corr,
    input logic                    i_ro_ev_frame_out,
    input logic                    i_ro_ev_frame_uncorr,
    input logic                    i_ro_ev_frame_drop,
    input logic                    i_ro_ev_chk_fail,
    input logic                    i_ro_ev_mfc_jump,
    input logic [       MFC_W-1:0] i_ro_hdr_mfc,
    input logic [    STATUS_W-1:0] i_ro_hdr_status,

    // transmit path
    input logic i_tx_ev_frame,
    input logic i_tx_ev_len_short,
    input logic i_tx_ev_len_long,

    output rx_cfg_t                o_rx_cfg,
    output logic                   o_rx_en_nxt,  // RX_EN in the next cycle
    output logic                   o_tx_en,
    output logic    [STATUS_W-1:0] o_tx_status,
    output logic                   o_irq
);

  // CONFIGURATION REGISTER LIST
  // The lists below are packed arrays, so each concatenation names its last entry first.
  localparam int unsigned CFG_CTRL = 0;
  localparam int unsigned CFG_FR = 1;
  localparam int unsigned CFG_REL = 2;
  localparam int unsigned CFG_TX = 3;
  localparam int unsigned CFG_BER = 4;
  localparam int unsigned CFG_IRQ_EN = 5;
  localparam int unsigned CFGS = 6;

  localparam logic [CFGS-1:0][REG_ADDR_W-1:0] CFG_ADDR = {
    REG_IRQ_ENABLE_ADDR,
    REG_BER_CFG_ADDR,
    REG_TX_STATUS_ADDR,
    REG_REL_CFG_ADDR,
    REG_FR_CFG_ADDR,
    REG_CTRL_ADDR
  };
  localparam logic [CFGS-1:0][REG_DATA_W-1:0] CFG_RESET = {
    REG_IRQ_ENABLE_RESET,
    REG_BER_CFG_RESET,
    REG_TX_STATUS_RESET,
    REG_REL_CFG_RESET,
    REG_FR_CFG_RESET,
    REG_CTRL_RESET
  };
  localparam logic [CFGS-1:0][REG_DATA_W-1:0] CFG_WMASK = {
    REG_IRQ_ENABLE_WMASK,
    REG_BER_CFG_WMASK,
    REG_TX_STATUS_WMASK,
    REG_REL_CFG_WMASK,
    REG_FR_CFG_WMASK,
    REG_CTRL_WMASK
  };

  // COUNTER LIST
  localparam int unsigned COUNTERS = 19;
  localparam int unsigned INC_W = INNER_CORR_W;

  localparam logic [COUNTERS-1:0][REG_ADDR_W-1:0] COUNTER_ADDR = {
    REG_CNT_TX_LONG_ADDR,
    REG_CNT_TX_SHORT_ADDR,
    REG_CNT_TX_FRAME_ADDR,
    REG_CNT_TX_LEN_ERR_ADDR,
    REG_CNT_MFC_JUMP_ADDR,
    REG_CNT_SLIP_ADDR,
    REG_CNT_LOSS_ADDR,
    REG_CNT_LOCK_ADDR,
    REG_CNT_FRAME_DROP_ADDR,
    REG_CNT_FRAME_OUT_ADDR,
    REG_CNT_FRAME_UNCORR_ADDR,
    REG_CNT_CHK_FAIL_ADDR,
    REG_CNT_UNREPLAYED_ADDR,
    REG_CNT_STALE_ADDR,
    REG_CNT_REFUSED_ADDR,
    REG_CNT_VETO_ADDR,
    REG_CNT_OUTER_CORR_ADDR,
    REG_CNT_SC_FLIPS_ADDR,
    REG_CNT_INNER_CORR_ADDR
  };

  // READ-ONLY REGISTER LIST
  localparam int unsigned RO_ID = 0;
  localparam int unsigned RO_VERSION = 1;
  localparam int unsigned RO_RX_STATE = 2;
  localparam int unsigned RO_RX_HEADER = 3;
  localparam int unsigned RO_BER_COUNT = 4;
  localparam int unsigned RO_BER_STATUS = 5;
  localparam int unsigned ROS = 6;

  localparam logic [ROS-1:0][REG_ADDR_W-1:0] RO_ADDR = {
    REG_BER_STATUS_ADDR,
    REG_BER_COUNT_ADDR,
    REG_RX_HEADER_ADDR,
    REG_RX_STATE_ADDR,
    REG_VERSION_ADDR,
    REG_ID_ADDR
  };

  // APB ACCESS
  // Read data, error and write permission are captured in the setup phase, so PREADY
  // rises in the following cycle and the read mux stays off the port timing.
  logic                  ready_r;
  logic                  capture;
  logic                  commit;
  logic [REG_ADDR_W-1:0] addr_r;
  logic                  write_ok_r;
  logic                  err_r;
  logic [REG_DATA_W-1:0] rdata_r;
  logic [REG_DATA_W-1:0] rdata;
  logic                  mapped;
  logic                  read_only;
  logic [      CFGS-1:0] cfg_sel_r;  // a write to each configuration register is set up

  assign capture = i_psel && !ready_r;
  assign commit  = i_psel && i_penable && ready_r && write_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r    <= 1'b0;
      addr_r     <= '0;
      write_ok_r <= 1'b0;
      err_r      <= 1'b0;
      rdata_r    <= '0;
      cfg_sel_r  <= '0;
    end else begin
      ready_r <= capture;
      for (int c = 0; c < CFGS; c++) cfg_sel_r[c] <= capture && i_pwrite && i_paddr == CFG_ADDR[c];
      if (capture) begin
        addr_r     <= i_paddr;
        write_ok_r <= i_pwrite && mapped && !read_only;
        err_r      <= !mapped || (i_pwrite && read_only);
        rdata_r    <= rdata;
      end
    end
  end

  // A setup phase captured in the cycle before reset must not complete in the reset cycle.
  assign o_pready  = ready_r && i_rst_n;
  assign o_prdata  = rdata_r;
  assign o_pslverr = o_pready && err_r;

  // PPROT is accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

  // WRITE DATA
  logic [REG_DATA_W-1:0] strobe_mask;

  always_comb begin
    for (int b = 0; b < STRB_W; b++) strobe_mask[8*b+:8] = {8{i_pstrb[b]}};
  end

  // CONFIGURATION REGISTERS
  logic [CFGS-1:0][REG_DATA_W-1:0] cfg_r;
  logic [CFGS-1:0][REG_DATA_W-1:0] cfg_nxt;
  logic [CFGS-1:0][REG_DATA_W-1:0] cfg_mask;
  logic [CFGS-1:0]                 cfg_write;

  // The address decode of a configuration write is registered in the setup phase, so that
  // i_penable meets a single gate before the write enables.
  always_comb begin
    for (int c = 0; c < CFGS; c++) begin
      cfg_write[c] = i_psel && i_penable && cfg_sel_r[c];
      cfg_mask[c]  = strobe_mask & CFG_WMASK[c] & {REG_DATA_W{cfg_write[c]}};
      cfg_nxt[c]   = (cfg_r[c] & ~cfg_mask[c]) | (i_pwdata & cfg_mask[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cfg_r <= CFG_RESET;
    else cfg_r <= cfg_nxt;
  end

  assign o_rx_cfg.rx_en = cfg_r[CFG_CTRL][CTRL_RX_EN_LSB];
  assign o_rx_cfg.fr_thresh = cfg_r[CFG_FR][FR_CFG_THRESH_LSB+:FR_THRESH_W];
  assign o_rx_cfg.n_lock = cfg_r[CFG_FR][FR_CFG_N_LOCK_LSB+:FR_COUNT_W];
  assign o_rx_cfg.n_loss = cfg_r[CFG_FR][FR_CFG_N_LOSS_LSB+:FR_COUNT_W];
  assign o_rx_cfg.rel_thresh = cfg_r[CFG_REL][REL_CFG_THRESH_LSB+:REL_THRESH_W];
  assign o_rx_cfg.n_burst = cfg_r[CFG_REL][REL_CFG_N_BURST_LSB+:UNSAT_W];
  assign o_rx_en_nxt = i_rst_n ? cfg_nxt[CFG_CTRL][CTRL_RX_EN_LSB] : REG_CTRL_RESET[CTRL_RX_EN_LSB];
  assign o_tx_en = cfg_r[CFG_CTRL][CTRL_TX_EN_LSB];
  assign o_tx_status = cfg_r[CFG_TX][TX_STATUS_STATUS_LSB+:STATUS_W];

  // EVENT INPUTS
  // The paths reset from a registered copy of i_rst_n and so run for one cycle after it
  // falls. The input registers stay in reset for that extra cycle to avoid counting what the
  // paths report from it after a reset of a single cycle.
  logic rst_n_d_r;
  logic event_rst_n;

  always_ff @(posedge i_clk) begin
    rst_n_d_r <= i_rst_n;
  end

  assign event_rst_n = i_rst_n && rst_n_d_r;

  logic                    locked_r;
  logic                    inverted_r;
  logic                    ev_lock_r;
  logic                    ev_loss_r;
  logic                    ev_slip_r;
  logic [INNER_CORR_W-1:0] inner_corr_r;
  logic                    ho_frame_r;
  logic [     FLIPS_W-1:0] flips_r;
  logic [    DEC_EV_W-1:0] veto_r;
  logic [    DEC_EV_W-1:0] stale_r;
  logic [    DEC_EV_W-1:0] refused_r;
  logic                    unreplayed_r;
  logic [OUTER_CORR_W-1:0] outer_corr_r;
  logic                    frame_out_r;
  logic                    frame_uncorr_r;
  logic                    frame_drop_r;
  logic                    chk_fail_r;
  logic                    mfc_jump_r;
  logic [       MFC_W-1:0] hdr_mfc_r;
  logic [    STATUS_W-1:0] hdr_status_r;
  logic                    tx_frame_r;
  logic                    tx_short_r;
  logic                    tx_long_r;

  always_ff @(posedge i_clk) begin
    if (!event_rst_n) begin
      locked_r       <= 1'b0;
      inverted_r     <= 1'b0;
      ev_lock_r      <= 1'b0;
      ev_loss_r      <= 1'b0;
      ev_slip_r      <= 1'b0;
      inner_corr_r   <= '0;
      ho_frame_r     <= 1'b0;
      flips_r        <= '0;
      veto_r         <= '0;
      stale_r        <= '0;
      refused_r      <= '0;
      unreplayed_r   <= 1'b0;
      outer_corr_r   <= '0;
      frame_out_r    <= 1'b0;
      frame_uncorr_r <= 1'b0;
      frame_drop_r   <= 1'b0;
      chk_fail_r     <= 1'b0;
      mfc_jump_r     <= 1'b0;
      hdr_mfc_r      <= '0;
      hdr_status_r   <= '0;
      tx_frame_r     <= 1'b0;
      tx_short_r     <= 1'b0;
      tx_long_r      <= 1'b0;
    end else begin
      locked_r       <= i_fr_locked;
      inverted_r     <= i_fr_inverted;
      ev_lock_r      <= i_fr_ev_lock;
      ev_loss_r      <= i_fr_ev_loss;
      ev_slip_r      <= i_fr_ev_slip;
      inner_corr_r   <= i_ho_ev_inner_corr;
      ho_frame_r     <= i_ho_ev_frame;
      flips_r        <= i_sw_ev_flips;
      veto_r         <= i_sw_ev_veto;
      stale_r        <= i_sw_ev_stale;
      refused_r      <= i_sw_ev_refused;
      unreplayed_r   <= i_sw_ev_unreplayed;
      outer_corr_r   <= i_ro_ev_outer_corr;
      frame_out_r    <= i_ro_ev_frame_out;
      frame_uncorr_r <= i_ro_ev_frame_uncorr;
      frame_drop_r   <= i_ro_ev_frame_drop;
      chk_fail_r     <= i_ro_ev_chk_fail;
      mfc_jump_r     <= i_ro_ev_mfc_jump;
      hdr_mfc_r      <= i_ro_hdr_mfc;
      hdr_status_r   <= i_ro_hdr_status;
      tx_frame_r     <= i_tx_ev_frame;
      tx_short_r     <= i_tx_ev_len_short;
      tx_long_r      <= i_tx_ev_len_long;
    end
  end

  // EVENT COUNTERS
  logic [COUNTERS-1:0][     INC_W-1:0] cnt_inc;
  logic [COUNTERS-1:0]                 cnt_clear;
  logic [COUNTERS-1:0][REG_DATA_W-1:0] cnt_value;
  logic [COUNTERS-1:0]                 cnt_saturated;

  assign cnt_inc = {
    INC_W'(tx_long_r),
    INC_W'(tx_short_r),
    INC_W'(tx_frame_r),
    INC_W'(tx_short_r) + INC_W'(tx_long_r),
    INC_W'(mfc_jump_r),
    INC_W'(ev_slip_r),
    INC_W'(ev_loss_r),
    INC_W'(ev_lock_r),
    INC_W'(frame_drop_r),
    INC_W'(frame_out_r),
    INC_W'(frame_uncorr_r),
    INC_W'(chk_fail_r),
    INC_W'(unreplayed_r),
    INC_W'(stale_r),
    INC_W'(refused_r),
    INC_W'(veto_r),
    INC_W'(outer_corr_r),
    INC_W'(flips_r),
    inner_corr_r
  };

  for (genvar i = 0; i < COUNTERS; i++) begin : g_cnt
    assign cnt_clear[i] = commit && addr_r == COUNTER_ADDR[i];

    bfec_regs_cnt #(
        .INC_W(INC_W)
    ) u_cnt (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (cnt_clear[i]),
        .i_inc      (cnt_inc[i]),
        .o_count    (cnt_value[i]),
        .o_saturated(cnt_saturated[i])
    );
  end

  // BER WINDOW
  logic [          REG_DATA_W-1:0] ber_total;
  logic [         BER_CFG_K_W-1:0] ber_k;
  logic                            ber_valid;
  logic [BER_STATUS_WINDOWS_W-1:0] ber_windows;
  logic                            ber_done;

  // K as a write would leave it, whether or not a write takes place, so that the test for a
  // one-frame window does not wait for the write enable.
  logic [         BER_CFG_K_W-1:0] ber_k_mask;
  logic [         BER_CFG_K_W-1:0] ber_k_written;

  assign ber_k_mask = strobe_mask[BER_CFG_K_LSB+:BER_CFG_K_W]
      & CFG_WMASK[CFG_BER][BER_CFG_K_LSB+:BER_CFG_K_W];
  assign ber_k_written = (cfg_r[CFG_BER][BER_CFG_K_LSB+:BER_CFG_K_W] & ~ber_k_mask)
      | (i_pwdata[BER_CFG_K_LSB+:BER_CFG_K_W] & ber_k_mask);

  bfec_regs_ber #(
      .INNER_W(INNER_CORR_W),
      .FLIPS_W(FLIPS_W),
      .OUTER_W(OUTER_CORR_W),
      .K_W    (BER_CFG_K_W),
      .K_RESET(int'(REG_BER_CFG_RESET[BER_CFG_K_LSB+:BER_CFG_K_W]))
  ) u_ber (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_inner_corr(inner_corr_r),
      .i_flips     (flips_r),
      .i_outer_corr(outer_corr_r),
      .i_frame     (ho_frame_r),
      .i_restart   (cfg_write[CFG_BER]),
      .i_k         (cfg_nxt[CFG_BER][BER_CFG_K_LSB+:BER_CFG_K_W]),
      .i_k_zero    (ber_k_written == '0),
      .o_total     (ber_total),
      .o_k         (ber_k),
      .o_valid     (ber_valid),
      .o_windows   (ber_windows),
      .o_done      (ber_done)
  );

  // INTERRUPTS
  logic [REG_DATA_W-1:0] irq_set;
  logic [REG_DATA_W-1:0] irq_clear;
  logic [REG_DATA_W-1:0] irq_status_nxt;
  logic [REG_DATA_W-1:0] irq_status_r;
  logic                  irq_r;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_STATUS_LOCK_LSB] = ev_lock_r;
    irq_set[IRQ_STATUS_LOSS_LSB] = ev_loss_r;
    irq_set[IRQ_STATUS_SLIP_LSB] = ev_slip_r;
    irq_set[IRQ_STATUS_UNCORR_LSB] = frame_uncorr_r;
    irq_set[IRQ_STATUS_DROP_LSB] = frame_drop_r;
    irq_set[IRQ_STATUS_CHK_FAIL_LSB] = chk_fail_r;
    irq_set[IRQ_STATUS_SATURATED_LSB] = |cnt_saturated;
    irq_set[IRQ_STATUS_MFC_JUMP_LSB] = mfc_jump_r;
    irq_set[IRQ_STATUS_OVERLOAD_LSB] = refused_r != '0 || unreplayed_r;
    irq_set[IRQ_STATUS_BER_DONE_LSB] = ber_done;
    irq_set[IRQ_STATUS_TX_LEN_LSB] = tx_short_r || tx_long_r;
  end

  // A source that fires in the cycle of a clearing write leaves its bit set.
  assign irq_clear = (commit && addr_r == REG_IRQ_STATUS_ADDR) ?
      i_pwdata & strobe_mask & REG_IRQ_STATUS_WMASK : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= REG_IRQ_STATUS_RESET;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & cfg_nxt[CFG_IRQ_EN]);
    end
  end

  assign o_irq = irq_r;

  // READ DATA
  logic [ROS-1:0][REG_DATA_W-1:0] ro_value;

  always_comb begin
    ro_value = '0;
    ro_value[RO_ID] = REG_ID_RESET;
    ro_value[RO_VERSION] = REG_VERSION_RESET;
    ro_value[RO_RX_STATE][RX_STATE_LOCKED_LSB] = locked_r;
    ro_value[RO_RX_STATE][RX_STATE_INVERTED_LSB] = inverted_r;
    ro_value[RO_RX_HEADER][RX_HEADER_MFC_LSB+:MFC_W] = hdr_mfc_r;
    ro_value[RO_RX_HEADER][RX_HEADER_STATUS_LSB+:STATUS_W] = hdr_status_r;
    ro_value[RO_BER_COUNT] = ber_total;
    ro_value[RO_BER_STATUS][BER_STATUS_K_LSB+:BER_STATUS_K_W] = ber_k;
    ro_value[RO_BER_STATUS][BER_STATUS_VALID_LSB] = ber_valid;
    ro_value[RO_BER_STATUS][BER_STATUS_WINDOWS_LSB+:BER_STATUS_WINDOWS_W] = ber_windows;
  end

  // Every mapped address matches exactly one entry, so the OR of the hits is the read mux.
  always_comb begin
    rdata = '0;
    mapped = 1'b0;
    read_only = 1'b0;
    for (int r = 0; r < ROS; r++) begin
      if (i_paddr == RO_ADDR[r]) begin
        rdata |= ro_value[r];
        mapped = 1'b1;
        read_only = 1'b1;
      end
    end
    for (int c = 0; c < CFGS; c++) begin
      if (i_paddr == CFG_ADDR[c]) begin
        rdata |= cfg_r[c];
        mapped = 1'b1;
      end
    end
    for (int i = 0; i < COUNTERS; i++) begin
      if (i_paddr == COUNTER_ADDR[i]) begin
        rdata |= cnt_value[i];
        mapped = 1'b1;
      end
    end
    if (i_paddr == REG_IRQ_STATUS_ADDR) begin
      rdata |= irq_status_r;
      mapped = 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CFGS-1:0] cfg_write_ref;
  always_comb begin
    for (int c = 0; c < CFGS; c++) cfg_write_ref[c] = commit && addr_r == CFG_ADDR[c];
  end

  a_cfg_write_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_write == cfg_write_ref)
  else $error("configuration write decode differs from the captured access");

  if (FR_CFG_THRESH_W != FR_THRESH_W || FR_CFG_N_LOCK_W != FR_COUNT_W ||
      FR_CFG_N_LOSS_W != FR_COUNT_W || REL_CFG_THRESH_W != REL_THRESH_W ||
      REL_CFG_N_BURST_W != UNSAT_W || TX_STATUS_STATUS_W != STATUS_W ||
      RX_HEADER_MFC_W != MFC_W || RX_HEADER_STATUS_W != STATUS_W ||
      BER_STATUS_K_W != BER_CFG_K_W) begin : g_map_mismatch
    $error("register table field widths disagree with bfec_pkg");
  end

  a_ready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r |=> !ready_r)
  else $error("PREADY held for two cycles");
  a_no_write_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_ok_r |-> !err_r)
  else $error("erroring access allowed to write");
  a_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq == |(irq_status_r & cfg_r[CFG_IRQ_EN]))
  else $error("o_irq disagrees with status and enable");
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_pready, o_pslverr, o_irq}
  ))
  else $error("APB or interrupt output unknown");
`endif

endmodule
