// Reset check of the inner decoder netlist from unknown state.
module bfec_ldpc_dec_reset_tb;
  import bfec_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic i_valid;
  logic i_eos;
  logic o_valid;
  logic o_eos;

  // IDLE INPUTS
  assign i_valid = idle ? 1'b0 : 1'bx;
  assign i_eos   = idle ? 1'b0 : 1'bx;

  bfec_ldpc_dec u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(i_valid),
      .i_tag(),
      .i_eos(i_eos),
      .i_llr(),
      .o_valid(o_valid),
      .o_tag(),
      .o_eos(o_eos),
      .o_cw()
  );

  bfec_gls_reset_check #(
      .WIDTH(2),
      .NAMES("valid eos")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({o_valid, o_eos})
  );

endmodule
