// Reset check of the output stage netlist from unknown state.
module bfec_rx_out_reset_tb;
  import bfec_pkg::*;

  logic clk;
  logic rst_n;
  logic idle;

  logic i_rx_en;
  logic i_drain_valid;
  logic i_res_valid;
  logic o_tvalid;
  logic i_tready;
  logic o_tlast;
  logic o_tuser;
  logic [$clog2(OUTER_CW*OUTER_T+1)-1:0] o_ev_outer_corr;
  logic o_ev_frame_out;
  logic o_ev_frame_uncorr;
  logic o_ev_frame_drop;
  logic o_ev_chk_fail;
  logic o_ev_mfc_jump;

  // IDLE INPUTS
  assign i_rx_en = idle ? 1'b1 : 1'bx;
  assign i_drain_valid = idle ? 1'b0 : 1'bx;
  assign i_res_valid = idle ? 1'b0 : 1'bx;
  assign i_tready = idle ? 1'b1 : 1'bx;

  bfec_rx_out u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rx_en(i_rx_en),
      .i_ram_en(rst_n),
      .i_drain_valid(i_drain_valid),
      .i_drain(),
      .i_res_valid(i_res_valid),
      .i_res(),
      .o_tvalid(o_tvalid),
      .i_tready(i_tready),
      .o_tdata(),
      .o_tkeep(),
      .o_tlast(o_tlast),
      .o_tuser(o_tuser),
      .o_ev_outer_corr(o_ev_outer_corr),
      .o_ev_frame_out(o_ev_frame_out),
      .o_ev_frame_uncorr(o_ev_frame_uncorr),
      .o_ev_frame_drop(o_ev_frame_drop),
      .o_ev_chk_fail(o_ev_chk_fail),
      .o_ev_mfc_jump(o_ev_mfc_jump),
      .o_hdr_mfc(),
      .o_hdr_status()
  );

  bfec_gls_reset_check #(
      .WIDTH(8 + $bits(o_ev_outer_corr)),
      .NAMES("tvalid tlast tuser ev_frame_out ev_frame_uncorr ev_frame_drop ev_chk_fail ev_mfc_jump ev_outer_corr")
  ) u_check (
      .o_clk(clk),
      .o_rst_n(rst_n),
      .o_idle(idle),
      .i_control({
        o_tvalid,
        o_tlast,
        o_tuser,
        o_ev_frame_out,
        o_ev_frame_uncorr,
        o_ev_frame_drop,
        o_ev_chk_fail,
        o_ev_mfc_jump,
        o_ev_outer_corr
      })
  );

endmodule
