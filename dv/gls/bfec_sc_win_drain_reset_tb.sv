// Reset check of the window drain netlist from unknown state.
module bfec_sc_win_drain_reset_tb;
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic start;
  logic mem_rd;
  logic syn_rd;
  logic drain_valid;

  // IDLE INPUTS
  assign start = idle ? 1'b0 : 1'bx;

  bfec_sc_win_drain u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_present(),
      .i_chk_skip(),
      .i_slot(),
      .o_mem_rd(mem_rd),
      .o_mem_slot(),
      .o_mem_row(),
      .i_mem_tiles(),
      .o_syn_rd(syn_rd),
      .o_syn_slot(),
      .o_syn_pair(),
      .i_syn(),
      .o_drain_valid(drain_valid),
      .o_drain()
  );

  // CONTROL OUTPUTS
  // Slot, row, pair and the drained fields count only under their strobes.
  bfec_gls_reset_check #(
      .WIDTH(3),
      .NAMES("mem_rd syn_rd drain_valid")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({mem_rd, syn_rd, drain_valid})
  );

endmodule
