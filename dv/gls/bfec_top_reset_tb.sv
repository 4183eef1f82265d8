// Reset check of the linked top-level netlist from unknown state.
module bfec_top_reset_tb;
  import bfec_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic i_llr_valid;
  logic o_rx_tvalid;
  logic i_rx_tready;
  logic o_rx_tlast;
  logic o_rx_tuser;
  logic i_tx_tvalid;
  logic o_tx_tready;
  logic o_line_valid;
  logic i_line_ready;
  logic i_psel;
  logic i_penable;
  logic o_pready;
  logic o_pslverr;
  logic o_irq;

  // IDLE INPUTS
  assign i_llr_valid = idle ? 1'b0 : 1'bx;
  assign i_rx_tready = idle ? 1'b1 : 1'bx;
  assign i_tx_tvalid = idle ? 1'b0 : 1'bx;
  assign i_line_ready = idle ? 1'b1 : 1'bx;
  assign i_psel = idle ? 1'b0 : 1'bx;
  assign i_penable = idle ? 1'b0 : 1'bx;

  bfec_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_llr_valid(i_llr_valid),
      .i_llr(),
      .o_rx_tvalid(o_rx_tvalid),
      .i_rx_tready(i_rx_tready),
      .o_rx_tdata(),
      .o_rx_tkeep(),
      .o_rx_tlast(o_rx_tlast),
      .o_rx_tuser(o_rx_tuser),
      .i_tx_tvalid(i_tx_tvalid),
      .o_tx_tready(o_tx_tready),
      .i_tx_tdata(),
      .i_tx_tkeep(),
      .i_tx_tlast(),
      .o_line_valid(o_line_valid),
      .i_line_ready(i_line_ready),
      .o_line_bits(),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(),
      .i_paddr(),
      .i_pwdata(),
      .i_pstrb(),
      .i_pprot(),
      .o_pready(o_pready),
      .o_prdata(),
      .o_pslverr(o_pslverr),
      .o_irq(o_irq)
  );

  bfec_gls_reset_check #(
      .WIDTH(8),
      .NAMES("rx_tvalid rx_tlast rx_tuser tx_tready line_valid pready pslverr irq")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({
        o_rx_tvalid, o_rx_tlast, o_rx_tuser, o_tx_tready, o_line_valid, o_pready, o_pslverr, o_irq
      })
  );

endmodule
