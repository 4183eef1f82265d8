// Reset check of the window delta queue netlist from unknown state.
module bfec_sc_win_dq_reset_tb;
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;

  localparam int unsigned INPUTS = DEC_LANES + DQ_CROSS;

  logic clk;
  logic rst_n;
  logic idle;

  dq_entry_t [BANKS-1:0][INPUTS-1:0] push;
  dq_entry_t [BANKS-1:0] wr;
  logic [BANKS-1:0][DQ_CNT_W-1:0] count;
  logic [BANKS-1:0][DQ_CNT_W-1:0] count_next;
  logic [DECODERS-1:0] query_valid;
  logic [DECODERS-1:0] query_hit;
  logic [BANKS-1:0] wr_valid;

  // IDLE INPUTS
  always_comb begin
    push = 'x;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned input_index = 0; input_index < INPUTS; input_index++) begin
        push[bank][input_index].valid = idle ? 1'b0 : 1'bx;
      end
    end
  end

  assign query_valid = idle ? '0 : 'x;

  bfec_sc_win_dq u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push(push),
      .o_wr(wr),
      .o_count(count),
      .o_count_next(count_next),
      .i_query_valid(query_valid),
      .i_query_slot(),
      .i_query_code(),
      .o_query_hit(query_hit)
  );

  // CONTROL OUTPUTS
  // The look-ahead count is the room input of the commit stages.
  always_comb for (int unsigned bank = 0; bank < BANKS; bank++) wr_valid[bank] = wr[bank].valid;

  bfec_gls_reset_check #(
      .WIDTH(BANKS + 2 * BANKS * DQ_CNT_W + DECODERS),
      .NAMES("wr_valid count count_next query_hit")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({wr_valid, count, count_next, query_hit})
  );

endmodule
