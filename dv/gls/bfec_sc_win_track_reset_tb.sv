// Reset check of the window stale tracker netlist from unknown state.
module bfec_sc_win_track_reset_tb;
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  slot_t [PASS_SETS-1:0] set_slot;
  issue_t [DECODERS-1:0] issue;
  logic [DECODERS-1:0] queued;
  delta_t [CROSS_DELTAS-1:0] mark;
  ofs_t [DECODERS-1:0] query_ofs;
  code_t [DECODERS-1:0] query_code;
  logic [DECODERS-1:0] query_bit;

  // IDLE INPUTS
  // A stale bit read at an unknown code is unknown in RTL as well, so the queries take a
  // new known code in every idle cycle. The bit follows the query in the same cycle, so
  // the inputs are idle from the last cycle of reset. Set slots come from the block indices.
  ofs_t [DECODERS-1:0] idle_ofs;
  code_t [DECODERS-1:0] idle_code;

  always @(posedge clk) begin
    for (int unsigned dec = 0; dec < DECODERS; dec++) begin
      idle_ofs[dec]  <= ofs_t'($urandom);
      idle_code[dec] <= code_t'($urandom);
    end
  end

  always_comb begin
    for (int unsigned set = 0; set < PASS_SETS; set++) set_slot[set] = idle ? slot_t'(set) : 'x;

    issue = 'x;
    for (int unsigned dec = 0; dec < DECODERS; dec++) issue[dec].valid = idle ? 1'b0 : 1'bx;

    mark = 'x;
    for (int unsigned delta = 0; delta < CROSS_DELTAS; delta++) begin
      mark[delta].valid = idle ? 1'b0 : 1'bx;
    end
  end

  assign queued = idle ? '0 : 'x;
  assign query_ofs = idle ? idle_ofs : 'x;
  assign query_code = idle ? idle_code : 'x;

  bfec_sc_win_track u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_set_slot(set_slot),
      .i_issue(issue),
      .i_queued(queued),
      .i_mark(mark),
      .i_query_ofs(query_ofs),
      .i_query_code(query_code),
      .o_query_bit(query_bit)
  );

  bfec_gls_reset_check #(
      .WIDTH(DECODERS),
      .NAMES("query_bit"),
      .IDLE_IN_RESET(1)
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control(query_bit)
  );

endmodule
