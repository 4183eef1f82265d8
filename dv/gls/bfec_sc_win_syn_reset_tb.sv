// Reset check of the window syndrome store netlist from unknown state.
module bfec_sc_win_syn_reset_tb;
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic [DEC_LANES-1:0][LANE_CODES-1:0] rd_valid;
  dq_entry_t [BANKS-1:0] dq_wr;
  logic csyn_valid;
  logic [ROWS_PER_CYCLE-1:0] rsyn_valid;
  logic dr_valid;
  logic [DECODERS-1:0] dec_valid;
  logic row_held;

  // IDLE INPUTS
  assign rd_valid   = idle ? '0 : 'x;
  assign csyn_valid = idle ? 1'b0 : 1'bx;
  assign rsyn_valid = idle ? '0 : 'x;
  assign dr_valid   = idle ? 1'b0 : 1'bx;

  always_comb begin
    dq_wr = 'x;
    for (int unsigned bank = 0; bank < BANKS; bank++) dq_wr[bank].valid = idle ? 1'b0 : 1'bx;
  end

  bfec_sc_win_syn u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rd_valid(rd_valid),
      .i_rd_slot(),
      .i_rd_code(),
      .o_dec_valid(dec_valid),
      .o_dec_syn(),
      .i_dq_wr(dq_wr),
      .i_csyn_valid(csyn_valid),
      .i_csyn(),
      .i_csyn_slot(),
      .i_rsyn_valid(rsyn_valid),
      .i_rsyn(),
      .i_rsyn_slot(),
      .o_row_held(row_held),
      .i_dr_valid(dr_valid),
      .i_dr_slot(),
      .i_dr_pair(),
      .o_dr_syn()
  );

  // CONTROL OUTPUTS
  // The drained syndromes are data of the drain's pair, not control.
  bfec_gls_reset_check #(
      .WIDTH(DECODERS + 1),
      .NAMES("dec_valid row_held")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({dec_valid, row_held})
  );

endmodule
