// Reset check of the window schedule netlist from unknown state.
module bfec_sc_win_sched_reset_tb;
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic start;
  logic [LANE_CODES-1:0] ret_stale;
  logic busy;
  logic [TAU_W-1:0] tau;
  logic [Q_W-1:0] q_last;
  issue_t [DEC_LANES-1:0][LANE_CODES-1:0] issue;
  logic [DECODERS-1:0] issue_valid;
  logic stripe_valid;
  logic unreplayed;

  // IDLE INPUTS
  // The stale decisions come from the commit stages, which are in reset as well.
  assign start = idle ? 1'b0 : 1'bx;
  assign ret_stale = idle ? '0 : 'x;

  bfec_sc_win_sched u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_jpar(),
      .i_set_valid(),
      .i_ret_stale(ret_stale),
      .i_ret_code(),
      .o_busy(busy),
      .o_tau(tau),
      .o_issue(issue),
      .o_q_last(q_last),
      .o_stripe_valid(stripe_valid),
      .o_stripe(),
      .o_unreplayed(unreplayed)
  );

  // CONTROL OUTPUTS
  // The cycle and last stripe are pass state, which the records read as control.
  always_comb begin
    for (int unsigned lane = 0; lane < DEC_LANES; lane++) begin
      for (int unsigned code = 0; code < LANE_CODES; code++) begin
        issue_valid[lane*LANE_CODES+code] = issue[lane][code].valid;
      end
    end
  end

  bfec_gls_reset_check #(
      .WIDTH(3 + DECODERS + TAU_W + Q_W),
      .NAMES("busy stripe_valid unreplayed issue_valid tau q_last")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({busy, stripe_valid, unreplayed, issue_valid, tau, q_last})
  );

endmodule
