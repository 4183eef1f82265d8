// Reset check of the staircase window netlist from unknown state.
module bfec_sc_window_reset_tb;
  import bfec_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic i_blk_start;
  logic i_blk_done;
  logic i_eos;
  logic i_tile_valid;
  logic [ROWS_PER_CYCLE-1:0] i_rsyn_valid;
  logic i_csyn_valid;
  logic o_drain_valid;
  logic [$clog2(DECODERS*SC_T+1)-1:0] o_ev_flips;
  logic [$clog2(DECODERS+1)-1:0] o_ev_veto;
  logic [$clog2(DECODERS+1)-1:0] o_ev_stale;
  logic [$clog2(DECODERS+1)-1:0] o_ev_refused;
  logic o_ev_unreplayed;

  // IDLE INPUTS
  assign i_blk_start = idle ? 1'b0 : 1'bx;
  assign i_blk_done = idle ? 1'b0 : 1'bx;
  assign i_eos = idle ? 1'b0 : 1'bx;
  assign i_tile_valid = idle ? 1'b0 : 1'bx;
  assign i_rsyn_valid = idle ? '0 : 'x;
  assign i_csyn_valid = idle ? 1'b0 : 1'bx;

  bfec_sc_window u_dut (
      .i_clk(clk),
      .i_rst_n({WIN_RST_COPIES{rst_n}}),
      .i_blk_start({BLK_START_COPIES{i_blk_start}}),
      .i_blk_info(),
      .i_blk_done({BLK_DONE_COPIES{i_blk_done}}),
      .i_eos(i_eos),
      .i_tile_valid(i_tile_valid),
      .i_tile(),
      .i_rsyn_valid(i_rsyn_valid),
      .i_rsyn(),
      .i_csyn_valid(i_csyn_valid),
      .i_csyn(),
      .o_drain_valid(o_drain_valid),
      .o_drain(),
      .o_ev_flips(o_ev_flips),
      .o_ev_veto(o_ev_veto),
      .o_ev_stale(o_ev_stale),
      .o_ev_refused(o_ev_refused),
      .o_ev_unreplayed(o_ev_unreplayed)
  );

  bfec_gls_reset_check #(
      .WIDTH(2 + $bits(o_ev_flips) + 3 * $bits(o_ev_veto)),
      .NAMES("drain_valid ev_unreplayed ev_flips ev_veto ev_stale ev_refused")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({o_drain_valid, o_ev_unreplayed, o_ev_flips, o_ev_veto, o_ev_stale, o_ev_refused})
  );

endmodule
