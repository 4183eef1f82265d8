// Outer BCH decoder: syndromes, key equation, affine root solver and bit positions.
module bfec_outer_dec
  import bfec_pkg::*;
  import bfec_outer_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  drain_t     i_drain,
    output logic       o_res_valid,
    output outer_res_t o_res
);

  logic syn_valid;
  outer_cw_syn_t syn;
  logic loc_valid;
  outer_locator_t loc;
  logic roots_valid;
  outer_roots_t roots;

  bfec_outer_syn u_syn (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_drain(i_drain),
      .o_valid(syn_valid),
      .o_syn  (syn)
  );

  bfec_outer_kes u_kes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(syn_valid),
      .i_syn  (syn),
      .o_valid(loc_valid),
      .o_loc  (loc)
  );

  bfec_outer_affine u_affine (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(loc_valid),
      .i_loc  (loc),
      .o_valid(roots_valid),
      .o_roots(roots)
  );

  bfec_outer_locate u_locate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (roots_valid),
      .i_roots    (roots),
      .o_res_valid(o_res_valid),
      .o_res      (o_res)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // A register length above OUTER_T is left only by more than OUTER_T errors, and the affine
  // solver fails it (deg_ok). Results leave in locator order, so a ring of the locators in
  // flight pairs every result with its locator. Codewords are 16 cycles apart and take 38
  // from locator to result, so three are in flight at most.
  localparam int unsigned TRACK = 4;
  localparam int unsigned TRACK_W = $clog2(TRACK);

  logic [TRACK-1:0] track_long_r;
  logic [TRACK-1:0][CW_W-1:0] track_cw_r;
  logic [TRACK_W:0] track_wr_r;
  logic [TRACK_W:0] track_rd_r;
  logic [TRACK_W:0] track_count;
  logic [TRACK_W-1:0] track_head;

  assign track_count = track_wr_r - track_rd_r;
  assign track_head  = track_rd_r[TRACK_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_wr_r <= '0;
      track_rd_r <= '0;
    end else begin
      if (loc_valid) begin
        track_long_r[track_wr_r[TRACK_W-1:0]] <= loc.deg > DEG_W'(OUTER_T);
        track_cw_r[track_wr_r[TRACK_W-1:0]] <= loc.cw;
        track_wr_r <= track_wr_r + (TRACK_W + 1)'(1);
      end
      if (o_res_valid) track_rd_r <= track_rd_r + (TRACK_W + 1)'(1);
    end
  end

  a_track_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loc_valid |-> track_count < (TRACK_W + 1)'(TRACK));

  a_result_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid |-> track_count != '0 && o_res.cw == track_cw_r[track_head]);

  a_long_locator_fails :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && track_long_r[track_head] |-> o_res.fail && o_res.count == '0 &&
      o_res.pos == '0);
`endif

endmodule
