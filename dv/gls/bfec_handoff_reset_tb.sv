// Reset check of the handoff netlist from unknown state.
module bfec_handoff_reset_tb;
  import bfec_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  rx_cfg_t i_cfg;
  logic i_valid;
  logic i_eos;
  logic i_llr_valid;
  logic [BLK_START_COPIES-1:0] o_blk_start;
  logic [BLK_DONE_COPIES-1:0] o_blk_done;
  logic o_eos;
  logic o_tile_valid;
  logic [ROWS_PER_CYCLE-1:0] o_rsyn_valid;
  logic o_csyn_valid;
  logic [$clog2(CW_PER_CYCLE*INNER_K+1)-1:0] o_ev_inner_corr;

  // IDLE INPUTS
  assign i_cfg = idle ? RX_CFG_DEF : 'x;
  assign i_valid = idle ? 1'b0 : 1'bx;
  assign i_eos = idle ? 1'b0 : 1'bx;
  assign i_llr_valid = idle ? 1'b0 : 1'bx;

  bfec_handoff u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cfg(i_cfg),
      .i_valid(i_valid),
      .i_tag(),
      .i_eos(i_eos),
      .i_cw(),
      .i_llr_valid(i_llr_valid),
      .i_llr(),
      .o_blk_start(o_blk_start),
      .o_blk_info(),
      .o_blk_done(o_blk_done),
      .o_eos(o_eos),
      .o_tile_valid(o_tile_valid),
      .o_tile(),
      .o_rsyn_valid(o_rsyn_valid),
      .o_rsyn(),
      .o_csyn_valid(o_csyn_valid),
      .o_csyn(),
      .o_ev_inner_corr(o_ev_inner_corr)
  );

  bfec_gls_reset_check #(
      .WIDTH(3 + BLK_START_COPIES + BLK_DONE_COPIES + ROWS_PER_CYCLE + $bits(o_ev_inner_corr)),
      .NAMES("blk_start blk_done eos tile_valid csyn_valid rsyn_valid ev_inner_corr")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({
        o_blk_start, o_blk_done, o_eos, o_tile_valid, o_csyn_valid, o_rsyn_valid, o_ev_inner_corr
      })
  );

endmodule
