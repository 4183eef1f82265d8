// Frame builder: payload intake, scrambler, gearbox, header and outer parity.
module bfec_tx_frame
  import bfec_pkg::*;
  import bfec_tx_pkg::*;
#(
    parameter int unsigned CREDITS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,

    input logic [STATUS_W-1:0] i_tx_status,

    input  logic                   i_tvalid,
    output logic                   o_tready,
    input  logic [     AXIS_W-1:0] i_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_tkeep,
    input  logic                   i_tlast,

    input logic i_credit,

    output logic       o_valid,
    output pair_tag_t  o_tag,
    output info_pair_t o_info,

    output logic o_ev_len_short,
    output logic o_ev_len_long
);

  // PAYLOAD INTAKE
  logic                    feed_valid;
  logic                    feed_take;
  logic       [AXIS_W-1:0] feed_beat;
  logic                    feed_first;
  frame_hdr_t              feed_hdr;

  bfec_tx_feed u_feed (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_live(i_live),
      .i_tx_status(i_tx_status),
      .i_tvalid(i_tvalid),
      .o_tready(o_tready),
      .i_tdata(i_tdata),
      .i_tkeep(i_tkeep),
      .i_tlast(i_tlast),
      .o_valid(feed_valid),
      .i_take(feed_take),
      .o_beat(feed_beat),
      .o_first(feed_first),
      .o_hdr(feed_hdr),
      .o_ev_len_short(o_ev_len_short),
      .o_ev_len_long(o_ev_len_long)
  );

  // GEARBOX AND HEADER
  logic       gear_valid;
  pair_tag_t  gear_tag;
  info_pair_t gear_info;

  bfec_tx_gear #(
      .CREDITS(CREDITS)
  ) u_gear (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(feed_valid),
      .o_take(feed_take),
      .i_beat(feed_beat),
      .i_first(feed_first),
      .i_hdr(feed_hdr),
      .i_credit(i_credit),
      .o_valid(gear_valid),
      .o_tag(gear_tag),
      .o_info(gear_info)
  );

  // OUTER PARITY
  bfec_tx_outer u_outer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(gear_valid),
      .i_tag  (gear_tag),
      .i_info (gear_info),
      .o_valid(o_valid),
      .o_tag  (o_tag),
      .o_info (o_info)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_tready, o_valid}))
  else $error("frame builder handshake unknown");
`endif

endmodule
