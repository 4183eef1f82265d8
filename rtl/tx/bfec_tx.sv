// Transmit path: payload stream in, encoded line words out.
module bfec_tx
  import bfec_pkg::*;
  import bfec_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_tx_en,
    input logic [STATUS_W-1:0] i_tx_status,

    // AXI4-Stream payload slave
    input  logic                   i_tx_tvalid,
    output logic                   o_tx_tready,
    input  logic [     AXIS_W-1:0] i_tx_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_tx_tkeep,
    input  logic                   i_tx_tlast,

    // line words
    output logic             o_line_valid,
    input  logic             i_line_ready,
    output logic [LANES-1:0] o_line_bits,

    // events, one cycle each
    output logic o_ev_frame,
    output logic o_ev_len_short,
    output logic o_ev_len_long
);

  // A credit comes back eight cycles after its row pair leaves the gearbox when the line
  // takes every word, so eight words of buffer keep the path at full rate.
  localparam int unsigned BUF_DEPTH = 8;

  // PATH RESET
  // The units take the registered reset only, so i_rst_n reaches them a cycle late and
  // clearing i_tx_en acts from the next cycle as before. The handshakes are also gated by the
  // raw inputs so that nothing is accepted in the cycle a reset is first seen.
  logic tx_rst_n_r;
  logic path_rst_n;
  logic live;

  always_ff @(posedge i_clk) begin
    tx_rst_n_r <= i_rst_n && i_tx_en;
  end

  assign path_rst_n = tx_rst_n_r;
  assign live = path_rst_n && i_rst_n && i_tx_en;

  // FRAME BUILDER
  logic       line_pop;
  logic       fr_valid;
  pair_tag_t  fr_tag;
  info_pair_t fr_info;

  bfec_tx_frame #(
      .CREDITS(BUF_DEPTH)
  ) u_frame (
      .i_clk(i_clk),
      .i_rst_n(path_rst_n),
      .i_live(live),
      .i_tx_status(i_tx_status),
      .i_tvalid(i_tx_tvalid),
      .o_tready(o_tx_tready),
      .i_tdata(i_tx_tdata),
      .i_tkeep(i_tx_tkeep),
      .i_tlast(i_tx_tlast),
      .i_credit(line_pop),
      .o_valid(fr_valid),
      .o_tag(fr_tag),
      .o_info(fr_info),
      .o_ev_len_short(o_ev_len_short),
      .o_ev_len_long(o_ev_len_long)
  );

  // STAIRCASE PARITY
  logic                   sc_valid;
  logic      [PAIR_W-1:0] sc_pair;
  row_pair_t              sc_rows;

  bfec_tx_sc_enc u_sc_enc (
      .i_clk  (i_clk),
      .i_rst_n(path_rst_n),
      .i_valid(fr_valid),
      .i_tag  (fr_tag),
      .i_info (fr_info),
      .o_valid(sc_valid),
      .o_pair (sc_pair),
      .o_rows (sc_rows)
  );

  // INNER PARITY
  logic             enc_valid;
  logic             enc_last;
  logic [LANES-1:0] enc_line;

  bfec_ldpc_enc #(
      .TAG_W(1)
  ) u_ldpc_enc (
      .i_clk  (i_clk),
      .i_rst_n(path_rst_n),
      .i_valid(sc_valid),
      .i_tag  (sc_pair == PAIR_W'(PAIRS - 1)),
      .i_info (sc_rows),
      .o_valid(enc_valid),
      .o_tag  (enc_last),
      .o_line (enc_line)
  );

  // LINE BUFFER
  logic head_valid;
  logic head_last;

  bfec_tx_buf #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(LANES + 1)
  ) u_buf (
      .i_clk  (i_clk),
      .i_rst_n(path_rst_n),
      .i_valid(enc_valid),
      .i_data ({enc_last, enc_line}),
      .o_valid(head_valid),
      .i_pop  (line_pop),
      .o_data ({head_last, o_line_bits})
  );

  assign o_line_valid = head_valid && live;
  assign line_pop = o_line_valid && i_line_ready;

  // EVENTS
  always_ff @(posedge i_clk) begin
    if (!path_rst_n) o_ev_frame <= 1'b0;
    else o_ev_frame <= line_pop && head_last;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A word offered and not taken stays, unless the path goes into reset meanwhile.
  a_line_held :
  assert property (@(posedge i_clk)
      o_line_valid && !i_line_ready ##1 live |-> o_line_valid && $stable(
      o_line_bits
  ))
  else $error("line word changed before it was accepted");

  a_no_line_in_reset :
  assert property (@(posedge i_clk) !live |-> !o_line_valid && !o_tx_tready)
  else $error("handshake offered in reset");

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!live) !$isunknown(i_line_ready))
  else $error("line ready unknown");
`endif

endmodule
