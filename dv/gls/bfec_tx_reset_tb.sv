// Reset check of the transmit netlist from unknown state.
module bfec_tx_reset_tb;
  import bfec_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic i_tx_en;
  logic [STATUS_W-1:0] i_tx_status;
  logic i_tx_tvalid;
  logic o_tx_tready;
  logic o_line_valid;
  logic i_line_ready;
  logic o_ev_frame;
  logic o_ev_len_short;
  logic o_ev_len_long;

  // IDLE INPUTS
  assign i_tx_en = idle ? 1'b1 : 1'bx;
  assign i_tx_status = idle ? '0 : 'x;
  assign i_tx_tvalid = idle ? 1'b0 : 1'bx;
  assign i_line_ready = idle ? 1'b1 : 1'bx;

  bfec_tx u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tx_en(i_tx_en),
      .i_tx_status(i_tx_status),
      .i_tx_tvalid(i_tx_tvalid),
      .o_tx_tready(o_tx_tready),
      .i_tx_tdata(),
      .i_tx_tkeep(),
      .i_tx_tlast(),
      .o_line_valid(o_line_valid),
      .i_line_ready(i_line_ready),
      .o_line_bits(),
      .o_ev_frame(o_ev_frame),
      .o_ev_len_short(o_ev_len_short),
      .o_ev_len_long(o_ev_len_long)
  );

  bfec_gls_reset_check #(
      .WIDTH(5),
      .NAMES("tx_tready line_valid ev_frame ev_len_short ev_len_long")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({o_tx_tready, o_line_valid, o_ev_frame, o_ev_len_short, o_ev_len_long})
  );

endmodule
