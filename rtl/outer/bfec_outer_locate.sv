// Outer-code locators from the affine solution set, one root a cycle, then sorted positions.
module bfec_outer_locate
  import bfec_pkg::*;
  import bfec_gf_pkg::*;
  import bfec_outer_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    input  outer_roots_t i_roots,
    output logic         o_res_valid,
    output outer_res_t   o_res
);

  localparam int unsigned CHECK_STAGE = RSQRT_LAT + 2;  // locator and its checks are ready
  localparam int unsigned LANE_STAGES = CHECK_STAGE + LOG_LAT;

  // SOLUTION SET HOLD
  // The set stays here while its four solutions go down the lane. Codewords come at least 16
  // cycles apart, so the hold is free again long before the next one.
  gf14_t [SLOTS-1:0] cand_r;
  logic [SLOTS-1:0] cand_ok_r;
  logic [CW_W-1:0] hold_cw_r;
  logic hold_fail_r;
  logic [DEG_W-1:0] hold_deg_r;
  logic hold_shifted_r;
  gf14_t hold_shift_r;
  gf14_t hold_lead_r;
  gf14_t hold_next_r;
  logic [SLOTS-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= {phase_r[SLOTS-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      hold_cw_r <= i_roots.cw;
      hold_fail_r <= i_roots.fail;
      hold_deg_r <= i_roots.deg;
      hold_shifted_r <= i_roots.shifted;
      hold_shift_r <= i_roots.shift;
      hold_lead_r <= i_roots.lead;
      hold_next_r <= i_roots.next;
      for (int k = 0; k < SLOTS; k++) begin
        cand_r[k] <= i_roots.z0 ^ (k[0] ? i_roots.k1 : '0) ^ (k[1] ? i_roots.k2 : '0);
        cand_ok_r[k] <= !i_roots.fail && k < (1 << i_roots.dim);
      end
    end
  end

  // LANE ENTRY
  logic feed_valid;
  gf14_t feed_z;
  lane_tag_t feed_tag;

  always_comb begin
    feed_valid = |phase_r;
    feed_z = '0;
    feed_tag = '0;
    feed_tag.cw = hold_cw_r;
    feed_tag.fail = hold_fail_r;
    feed_tag.deg = hold_deg_r;
    for (int k = 0; k < SLOTS; k++) begin
      if (phase_r[k]) begin
        feed_z = cand_r[k];
        feed_tag.slot = SLOT_W'(k);
        feed_tag.ok = cand_ok_r[k];
      end
    end
  end

  logic [LANE_STAGES:1] lane_valid_r;
  lane_tag_t tag_r[1:LANE_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= '0;
    end else begin
      lane_valid_r <= {lane_valid_r[LANE_STAGES-1:1], feed_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1] <= feed_tag;
    for (int s = 2; s <= LANE_STAGES; s++) tag_r[s] <= tag_r[s-1];
  end

  // LANE STAGES 1 TO 5: 1/z
  gf14_t rsqrt_z;
  gf14_t [RSQRT_LAT:1] z_r;

  bfec_outer_rsqrt u_rsqrt (
      .i_clk(i_clk),
      .i_x  (feed_z),
      .o_y  (rsqrt_z)
  );

  always_ff @(posedge i_clk) begin
    z_r[1] <= feed_z;
    for (int s = 2; s <= RSQRT_LAT; s++) z_r[s] <= z_r[s-1];
  end

  // LANE STAGE 6: LOCATOR
  gf14_t x_6_r;

  always_ff @(posedge i_clk) begin
    x_6_r <= hold_shifted_r ? hold_shift_r ^ gf14_frob(rsqrt_z, 1) : z_r[RSQRT_LAT];
  end

  // LANE STAGE 7: PADDING ROOTS
  // Zero and, for degree 2, lambda1/lambda0 were added to make the equation affine.
  gf14_t x_7_r;
  logic  keep_7_r;

  always_ff @(posedge i_clk) begin
    x_7_r <= x_6_r;
    keep_7_r <= x_6_r != '0 && !(hold_deg_r == DEG_W'(2) && gf14_mul(
        hold_lead_r, x_6_r
    ) == hold_next_r);
  end

  // LANE STAGES 8 TO 15: POSITION
  outer_log_ent_t log_ent;
  logic [LOG_LAT:1] keep_r;

  bfec_outer_log u_log (
      .i_clk(i_clk),
      .i_x  (x_7_r),
      .o_log(log_ent)
  );

  always_ff @(posedge i_clk) begin
    keep_r[1] <= keep_7_r;
    for (int s = 2; s <= LOG_LAT; s++) keep_r[s] <= keep_r[s-1];
  end

  // COLLECT
  // Solutions leave the lane in slot order on consecutive cycles; slot 3 completes the set.
  lane_tag_t tag_out;
  logic [SLOTS-1:0] found;
  logic [SLOTS-1:0] kept;
  logic [SLOTS-1:0][OUTER_POS_W-1:0] pos;
  logic [SLOTS-2:0] found_r;
  logic [SLOTS-2:0] kept_r;
  logic [SLOTS-2:0][OUTER_POS_W-1:0] pos_r;

  assign tag_out = tag_r[LANE_STAGES];

  always_comb begin
    found = {tag_out.ok && keep_r[LOG_LAT], found_r};
    kept  = {log_ent.kept, kept_r};
    pos   = {log_ent.pos, pos_r};
  end

  always_ff @(posedge i_clk) begin
    if (lane_valid_r[LANE_STAGES]) begin
      found_r <= found[SLOTS-1:1];
      kept_r  <= kept[SLOTS-1:1];
      pos_r   <= pos[SLOTS-1:1];
    end
  end

  // ORDER AND FAILURE
  logic last;
  logic order_valid_r;
  logic [CW_W-1:0] order_cw_r;
  logic order_fail_r;
  logic [2:0] order_count_r;
  logic [SLOTS-1:0] order_found_r;
  logic [SLOTS-1:0][OUTER_POS_W-1:0] order_pos_r;
  logic [SLOTS-1:0][SLOTS-1:0] below_r;  // [i][j]: root j is found and lies before root i

  assign last = lane_valid_r[LANE_STAGES] && tag_out.slot == SLOT_W'(SLOTS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_valid_r <= 1'b0;
    end else begin
      order_valid_r <= last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (last) begin
      order_cw_r <= tag_out.cw;
      order_count_r <= 3'($countones(found));
      order_fail_r <= tag_out.fail || $countones(
          found
      ) != int'(tag_out.deg) || (found & ~kept) != '0;
      order_found_r <= found;
      order_pos_r <= pos;
      for (int i = 0; i < SLOTS; i++) begin
        for (int j = 0; j < SLOTS; j++) begin
          below_r[i][j] <= j != i && found[j] && pos[j] < pos[i];
        end
      end
    end
  end

  // RESULT
  outer_res_t res;
  logic [SLOTS-1:0][SLOT_W-1:0] rank;

  always_comb begin
    res = '0;
    res.cw = order_cw_r;
    for (int i = 0; i < SLOTS; i++) rank[i] = SLOT_W'($countones(below_r[i]));
    if (order_fail_r) begin
      res.fail = 1'b1;
    end else begin
      res.count = order_count_r;
      for (int i = 0; i < SLOTS; i++) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (order_found_r[i] && rank[i] == SLOT_W'(k)) res.pos[k] |= order_pos_r[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_valid <= 1'b0;
      o_res <= '0;
    end else begin
      o_res_valid <= order_valid_r;
      if (order_valid_r) o_res <= res;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  gf14_t [LOG_LAT:1] log_in_r;
  gf14_t reciprocal_product;  // z (1/z) from the lane
  gf14_t log_power;  // alpha^(15327 - pos) from the log

  always_ff @(posedge i_clk) begin
    log_in_r <= {log_in_r[LOG_LAT-1:1], x_7_r};
  end

  assign reciprocal_product = gf14_mul(gf14_frob(rsqrt_z, 1), z_r[RSQRT_LAT]);
  assign log_power = gf14_alpha_pow(OUTER_EXP_MAX - int'(log_ent.pos));

  a_reciprocal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid_r[RSQRT_LAT] && z_r[RSQRT_LAT] != '0 |-> reciprocal_product == M14'(1));

  a_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid_r[LANE_STAGES] && log_ent.kept |-> log_power == log_in_r[LOG_LAT]);

  a_log_of_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid_r[LANE_STAGES] && log_in_r[LOG_LAT] == '0 |-> !log_ent.kept);

  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> phase_r == '0)
  else $error("bfec_outer_locate: a new solution set arrived while the last was feeding");

  a_fail_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && o_res.fail |-> o_res.count == '0 && o_res.pos == '0);
`endif

endmodule
