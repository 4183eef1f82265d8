// Reset check of the outer decoder netlist from unknown state.
module bfec_outer_dec_reset_tb;
  import bfec_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic i_valid;
  logic o_res_valid;

  // IDLE INPUTS
  assign i_valid = idle ? 1'b0 : 1'bx;

  bfec_outer_dec u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(i_valid),
      .i_drain(),
      .o_res_valid(o_res_valid),
      .o_res()
  );

  bfec_gls_reset_check #(
      .WIDTH(1),
      .NAMES("res_valid")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control(o_res_valid)
  );

endmodule
