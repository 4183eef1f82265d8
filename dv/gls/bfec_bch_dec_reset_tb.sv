// Reset check of the component decoder netlist from unknown state.
module bfec_bch_dec_reset_tb;
  import bfec_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic i_valid;
  logic o_valid;

  // IDLE INPUTS
  assign i_valid = idle ? 1'b0 : 1'bx;

  bfec_bch_dec u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(i_valid),
      .i_syn  (),
      .o_valid(o_valid),
      .o_loc  ()
  );

  bfec_gls_reset_check #(
      .WIDTH(1),
      .NAMES("valid")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control(o_valid)
  );

endmodule
