// Reset check of the synthesized register file: every flop and input starts unknown.
module bfec_regs_reset_tb;
  import bfec_pkg::*;
  import bfec_regs_map_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam realtime CLOCK_PERIOD = 2.083ns;

  // PORTS
  // Inputs are left unknown unless the check drives them.
  logic i_clk = 1'b0;
  logic i_rst_n;

  logic i_psel;
  logic i_penable;
  logic i_pwrite;
  logic [REG_ADDR_W-1:0] i_paddr;
  logic [REG_DATA_W-1:0] i_pwdata;
  logic [REG_DATA_W/8-1:0] i_pstrb;
  logic [2:0] i_pprot;
  logic o_pready;
  logic [REG_DATA_W-1:0] o_prdata;
  logic o_pslverr;

  logic i_fr_locked;
  logic i_fr_inverted;
  logic i_fr_ev_lock;
  logic i_fr_ev_loss;
  logic i_fr_ev_slip;

  logic [$clog2(CW_PER_CYCLE*INNER_K+1)-1:0] i_ho_ev_inner_corr;
  logic i_ho_ev_frame;
  logic [$clog2(DECODERS*SC_T+1)-1:0] i_sw_ev_flips;
  logic [$clog2(DECODERS+1)-1:0] i_sw_ev_veto;
  logic [$clog2(DECODERS+1)-1:0] i_sw_ev_stale;
  logic [$clog2(DECODERS+1)-1:0] i_sw_ev_refused;
  logic i_sw_ev_unreplayed;

  logic [$clog2(OUTER_CW*OUTER_T+1)-1:0] i_ro_ev_outer_corr;
  logic i_ro_ev_frame_out;
  logic i_ro_ev_frame_uncorr;
  logic i_ro_ev_frame_drop;
  logic i_ro_ev_chk_fail;
  logic i_ro_ev_mfc_jump;
  logic [MFC_W-1:0] i_ro_hdr_mfc;
  logic [STATUS_W-1:0] i_ro_hdr_status;

  logic i_tx_ev_frame;
  logic i_tx_ev_len_short;
  logic i_tx_ev_len_long;

  rx_cfg_t o_rx_cfg;
  logic o_rx_en_nxt;
  logic o_tx_en;
  logic [STATUS_W-1:0] o_tx_status;
  logic o_irq;

  always #(CLOCK_PERIOD / 2) i_clk = ~i_clk;

  bfec_regs u_dut (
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
      .i_fr_locked(i_fr_locked),
      .i_fr_inverted(i_fr_inverted),
      .i_fr_ev_lock(i_fr_ev_lock),
      .i_fr_ev_loss(i_fr_ev_loss),
      .i_fr_ev_slip(i_fr_ev_slip),
      .i_ho_ev_inner_corr(i_ho_ev_inner_corr),
      .i_ho_ev_frame(i_ho_ev_frame),
      .i_sw_ev_flips(i_sw_ev_flips),
      .i_sw_ev_veto(i_sw_ev_veto),
      .i_sw_ev_stale(i_sw_ev_stale),
      .i_sw_ev_refused(i_sw_ev_refused),
      .i_sw_ev_unreplayed(i_sw_ev_unreplayed),
      .i_ro_ev_outer_corr(i_ro_ev_outer_corr),
      .i_ro_ev_frame_out(i_ro_ev_frame_out),
      .i_ro_ev_frame_uncorr(i_ro_ev_frame_uncorr),
      .i_ro_ev_frame_drop(i_ro_ev_frame_drop),
      .i_ro_ev_chk_fail(i_ro_ev_chk_fail),
      .i_ro_ev_mfc_jump(i_ro_ev_mfc_jump),
      .i_ro_hdr_mfc(i_ro_hdr_mfc),
      .i_ro_hdr_status(i_ro_hdr_status),
      .i_tx_ev_frame(i_tx_ev_frame),
      .i_tx_ev_len_short(i_tx_ev_len_short),
      .i_tx_ev_len_long(i_tx_ev_len_long),
      .o_rx_cfg(o_rx_cfg),
      .o_rx_en_nxt(o_rx_en_nxt),
      .o_tx_en(o_tx_en),
      .o_tx_status(o_tx_status),
      .o_irq(o_irq)
  );

  // OUTPUT CHECK
  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic check_outputs(input string phase);
    logic [7:0] unknown;
    unknown = {
      $isunknown(o_pready),
      $isunknown(o_pslverr),
      $isunknown(o_prdata),
      $isunknown(o_rx_cfg),
      $isunknown(o_tx_en),
      $isunknown(o_tx_status),
      $isunknown(o_irq),
      $isunknown(o_rx_en_nxt)
    };
    checks++;
    if (unknown != '0) begin
      errors++;
      $error(
          "%s: unknown outputs (pready pslverr prdata rx_cfg tx_en tx_status irq rx_en_nxt) = %b at %t",
          phase, unknown[7:1], $realtime);
    end
  endtask

  // STIMULUS
  // Reset is held with every other input unknown, then released with the APB idle and
  // no events, while addresses and data stay unknown.
  initial begin
    i_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge i_clk);
    #(CLOCK_PERIOD / 4);
    check_outputs("in reset");

    i_psel = 1'b0;
    i_penable = 1'b0;
    i_fr_locked = 1'b0;
    i_fr_inverted = 1'b0;
    i_fr_ev_lock = 1'b0;
    i_fr_ev_loss = 1'b0;
    i_fr_ev_slip = 1'b0;
    i_ho_ev_inner_corr = '0;
    i_ho_ev_frame = 1'b0;
    i_sw_ev_flips = '0;
    i_sw_ev_veto = '0;
    i_sw_ev_stale = '0;
    i_sw_ev_refused = '0;
    i_sw_ev_unreplayed = 1'b0;
    i_ro_ev_outer_corr = '0;
    i_ro_ev_frame_out = 1'b0;
    i_ro_ev_frame_uncorr = 1'b0;
    i_ro_ev_frame_drop = 1'b0;
    i_ro_ev_chk_fail = 1'b0;
    i_ro_ev_mfc_jump = 1'b0;
    i_tx_ev_frame = 1'b0;
    i_tx_ev_len_short = 1'b0;
    i_tx_ev_len_long = 1'b0;
    i_rst_n = 1'b1;

    repeat (IDLE_CYCLES) begin
      @(posedge i_clk);
      #(CLOCK_PERIOD / 4);
      check_outputs("after reset");
    end

    if (checks == 0 || errors != 0) begin
      $fatal(1, "reset check failed: %0d of %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks, every output known from the end of reset", checks);
    $finish;
  end

endmodule
