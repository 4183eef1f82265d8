// Reset check of the framer netlist from unknown state.
module bfec_framer_reset_tb;
  import bfec_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  rx_cfg_t i_cfg;
  logic i_valid;
  logic o_valid;
  logic o_eos;
  logic o_locked;
  logic o_inverted;
  logic o_ev_lock;
  logic o_ev_loss;
  logic o_ev_slip;

  // IDLE INPUTS
  // The configuration holds the register reset values, as it does at the top.
  assign i_cfg   = idle ? RX_CFG_DEF : 'x;
  assign i_valid = idle ? 1'b0 : 1'bx;

  bfec_framer u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cfg(i_cfg),
      .i_valid(i_valid),
      .i_llr(),
      .o_valid(o_valid),
      .o_tag(),
      .o_eos(o_eos),
      .o_llr(),
      .o_locked(o_locked),
      .o_inverted(o_inverted),
      .o_ev_lock(o_ev_lock),
      .o_ev_loss(o_ev_loss),
      .o_ev_slip(o_ev_slip)
  );

  bfec_gls_reset_check #(
      .WIDTH(7),
      .NAMES("valid eos locked inverted ev_lock ev_loss ev_slip")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({o_valid, o_eos, o_locked, o_inverted, o_ev_lock, o_ev_loss, o_ev_slip})
  );

endmodule
