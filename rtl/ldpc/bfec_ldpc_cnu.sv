// Check-node unit: one check of one layer, four clock stages.
module bfec_ldpc_cnu
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
  import bfec_ldpc_dec_pkg::*;
(
    input logic i_clk,
    input logic [STAGE_CYCLES-1:0] i_enable,  // stage loads, one per clock stage

    input post_t [SLOTS-1:0] i_post,
    input msg_t              i_msg,   // message of the previous iteration

    output post_t [SLOTS-1:0] o_post,
    output msg_t              o_msg
);
  /* verilator no_inline_module */

  typedef struct packed {
    mag_t min1;
    mag_t min2;
    logic [SLOT_W-1:0] idx;
  } node_t;

  localparam mag_t MAG_MAX = '1;
  localparam logic signed [POST_W:0] SUM_MAX = (POST_W + 1)'(POST_MAX);

  // comparisons of one merge, taken a stage ahead of its multiplexers
  typedef struct packed {
    logic left_first;
    logic left_min2;
    logic right_min2;
  } decision_t;

  // Lower slots sit on the left, so a tie keeps the lowest slot.
  function automatic decision_t decide(input mag_t left_min1, input mag_t left_min2,
                                       input mag_t right_min1, input mag_t right_min2);
    decision_t decision;
    decision.left_first = left_min1 <= right_min1;
    decision.left_min2  = left_min2 < right_min1;
    decision.right_min2 = right_min2 < left_min1;
    return decision;
  endfunction

  function automatic node_t select(input node_t left, input node_t right,
                                   input decision_t decision);
    node_t node;
    if (decision.left_first) begin
      node.min1 = left.min1;
      node.idx  = left.idx;
      node.min2 = decision.left_min2 ? left.min2 : right.min1;
    end else begin
      node.min1 = right.min1;
      node.idx  = right.idx;
      node.min2 = decision.right_min2 ? right.min2 : left.min1;
    end
    return node;
  endfunction

  function automatic node_t merge(input node_t left, input node_t right);
    return select(left, right, decide(left.min1, left.min2, right.min1, right.min2));
  endfunction

  function automatic mag_t normalize(input mag_t n);
    return n - (n >> 2);
  endfunction

  // STAGE 1: Q = sat(P - R_old)
  smag_t [SLOTS-1:0] q_nxt;
  smag_t [SLOTS-1:0] q_r;

  // Both P - R and R - P are formed so that the magnitude needs no second carry chain.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic signed [POST_W:0] r_old;
      logic signed [POST_W:0] diff;
      logic [POST_W-1:0] diff_neg;
      logic [POST_W-1:0] mag;

      r_old = (POST_W + 1)'((s == int'(i_msg.idx)) ? i_msg.mag2 : i_msg.mag1);
      if (i_msg.sign[s]) r_old = -r_old;
      diff = (POST_W + 1)'(i_post[s]) - r_old;
      diff_neg = POST_W'(r_old - (POST_W + 1)'(i_post[s]));
      mag = diff[POST_W] ? diff_neg : diff[POST_W-1:0];

      q_nxt[s].neg = diff[POST_W];
      q_nxt[s].mag = mag[POST_W-1] ? QMAG_W'(POST_MAX) : mag[QMAG_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[0]) q_r <= q_nxt;
  end

  // STAGE 2: LOWER TREE LEVELS AND PARITY
  node_t [TREE_NODES-1:0] tree_nxt;
  decision_t [TREE_NODES/2-1:0] decision_nxt;
  logic check_parity;
  smag_t [SLOTS-1:0] q2_r;
  node_t [TREE_NODES-1:0] tree_r;
  decision_t [TREE_NODES/2-1:0] decision_r;
  logic parity2_r;

  always_comb begin
    node_t node[SLOTS];
    int unsigned width;

    for (int s = 0; s < SLOTS; s++) begin
      node[s].min1 = (|q_r[s].mag[QMAG_W-1:MAG_W]) ? MAG_MAX : q_r[s].mag[MAG_W-1:0];
      node[s].min2 = MAG_MAX;
      node[s].idx  = SLOT_W'(s);
    end

    // pairwise tree in place, an odd last node moves up unchanged
    width = SLOTS;
    for (int level = 0; level < TREE_SPLIT; level++) begin
      for (int i = 0; i < SLOTS / 2; i++) begin
        if (2 * i + 1 < width) node[i] = merge(node[2*i], node[2*i+1]);
      end
      if (width[0]) node[width>>1] = node[width-1];
      width = (width + 1) >> 1;
    end

    for (int n = 0; n < TREE_NODES; n++) tree_nxt[n] = node[n];
    for (int i = 0; i < TREE_NODES / 2; i++) begin
      decision_nxt[i] = decide(node[2*i].min1, node[2*i].min2, node[2*i+1].min1, node[2*i+1].min2);
    end

    check_parity = 1'b0;
    for (int s = 0; s < SLOTS; s++) check_parity ^= q_r[s].neg;
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[1]) begin
      q2_r <= q_r;
      tree_r <= tree_nxt;
      decision_r <= decision_nxt;
      parity2_r <= check_parity;
    end
  end

  // STAGE 3: UPPER TREE LEVELS
  node_t tree_root;
  smag_t [SLOTS-1:0] q3_r;
  mag_t min1_r;
  mag_t min2_r;
  logic [SLOT_W-1:0] idx_r;
  logic parity_r;

  always_comb begin
    node_t node[TREE_NODES];
    int unsigned width;

    for (int n = 0; n < TREE_NODES; n++) node[n] = tree_r[n];

    // the level split by the register, then the rest
    for (int i = 0; i < TREE_NODES / 2; i++) begin
      node[i] = select(tree_r[2*i], tree_r[2*i+1], decision_r[i]);
    end
    // An odd last node moves up unchanged. For an even count the copy lands past the live nodes.
    node[TREE_NODES/2] = tree_r[TREE_NODES-1];

    width = (TREE_NODES + 1) / 2;
    for (int level = TREE_SPLIT + 1; level < TREE_LEVELS; level++) begin
      for (int i = 0; i < TREE_NODES / 2; i++) begin
        if (2 * i + 1 < width) node[i] = merge(node[2*i], node[2*i+1]);
      end
      if (width[0]) node[width>>1] = node[width-1];
      width = (width + 1) >> 1;
    end
    tree_root = node[0];
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[2]) begin
      q3_r <= q2_r;
      min1_r <= tree_root.min1;
      min2_r <= tree_root.min2;
      idx_r <= tree_root.idx;
      parity_r <= parity2_r;
    end
  end

  // STAGE 4: R_NEW AND P = sat(Q + R_new)
  mag_t mag1;
  mag_t mag2;
  post_t [SLOTS-1:0] post_nxt;
  msg_t msg_nxt;

  // Q + R_new is +-(|Q| + r) with r the message as seen from a positive Q. Both signs are
  // formed in parallel and the sign of Q picks one.
  always_comb begin
    mag1 = normalize(min1_r);
    mag2 = normalize(min2_r);

    for (int s = 0; s < SLOTS; s++) begin
      logic signed [POST_W:0] r_new;
      logic signed [POST_W:0] sum_pos;
      logic signed [POST_W:0] sum_neg;

      r_new = (POST_W + 1)'((s == int'(idx_r)) ? mag2 : mag1);
      if (parity_r) r_new = -r_new;
      sum_pos = (POST_W + 1)'(q3_r[s].mag) + r_new;
      sum_neg = -(POST_W + 1)'(q3_r[s].mag) - r_new;

      if (!q3_r[s].neg) post_nxt[s] = (sum_pos > SUM_MAX) ? post_t'(SUM_MAX) : post_t'(sum_pos);
      else post_nxt[s] = (sum_neg < -SUM_MAX) ? post_t'(-SUM_MAX) : post_t'(sum_neg);

      msg_nxt.sign[s] = parity_r ^ q3_r[s].neg;
    end

    msg_nxt.idx  = idx_r;
    msg_nxt.mag1 = mag1;
    msg_nxt.mag2 = mag2;
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[3]) begin
      o_post <= post_nxt;
      o_msg  <= msg_nxt;
    end
  end

  // ASSERTIONS
  // Both hold for any register contents, so they need no reset.
`ifndef SYNTHESIS
  for (genvar n = 0; n < TREE_NODES; n++) begin : g_node_check
    a_tree_order :
    assert property (@(posedge i_clk)
        i_enable[1] |-> tree_nxt[n].min1 <= tree_nxt[n].min2 && tree_nxt[n].idx >> TREE_SPLIT == n)
    else $error("min tree node %0d out of order", n);
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_post_range :
    assert property (@(posedge i_clk) i_enable[3] |-> post_nxt[s] >= -post_t'(POST_MAX))
    else $error("posterior below -%0d", POST_MAX);
  end
`endif

endmodule
