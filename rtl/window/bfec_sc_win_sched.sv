// Pass schedule of the staircase window: issue order, stripe events and replays.
module bfec_sc_win_sched
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pass launch
    input logic                 i_start,
    input logic                 i_jpar,      // parity of the pass index j
    input logic [PASS_SETS-1:0] i_set_valid, // sets j-3 .. j

    // stale decisions of the retiring set
    input logic  [LANE_CODES-1:0] i_ret_stale,
    input code_t [LANE_CODES-1:0] i_ret_code,

    output logic                                    o_busy,
    output logic    [    TAU_W-1:0]                 o_tau,
    output issue_t  [DEC_LANES-1:0][LANE_CODES-1:0] o_issue,
    output logic    [      Q_W-1:0]                 o_q_last,
    output logic                                    o_stripe_valid,
    output stripe_t                                 o_stripe,
    output logic                                    o_unreplayed
);

  localparam int unsigned LIST_W = $clog2(REPLAY_STRIPES + 1);
  localparam int unsigned UNREPLAYED_W = CODE_W + 1;
  localparam int unsigned REPLAY_FIRST_K = STREAM_CODES;

  // PASS STATE
  logic busy_r;
  logic [TAU_W-1:0] tau_r;
  logic jpar_r;
  logic [PASS_SETS-1:0] set_valid_r;
  logic [TAU_W-1:0] end_tau_r;
  logic end_known_r;
  logic busy_nxt;
  logic [TAU_W-1:0] tau_nxt;
  logic jpar_nxt;
  logic [PASS_SETS-1:0] set_valid_nxt;

  logic retiring_second;  // the retiring set j-3 is decoded in the second half
  assign retiring_second = !jpar_r && set_valid_r[0];

  always_comb begin
    busy_nxt = busy_r;
    tau_nxt = tau_r;
    jpar_nxt = jpar_r;
    set_valid_nxt = set_valid_r;
    if (i_start) begin
      busy_nxt = 1'b1;
      tau_nxt = '0;
      jpar_nxt = i_jpar;
      set_valid_nxt = i_set_valid;
    end else if (busy_r) begin
      tau_nxt = tau_r + 1'b1;
      if (end_known_r && tau_r == end_tau_r) busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      tau_r <= '0;
      jpar_r <= 1'b0;
      set_valid_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      tau_r <= tau_nxt;
      jpar_r <= jpar_nxt;
      set_valid_r <= set_valid_nxt;
    end
  end

  assign o_busy = busy_r;
  assign o_tau  = tau_r;

  // RETIRING-SET STALE MAP
  logic [TILES-1:0][STRIPE_CODES-1:0] stale_map_r;
  logic late_stale;  // stale decision after the replay list was taken

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      stale_map_r <= '0;
    end else begin
      for (int m = 0; m < LANE_CODES; m++) begin
        if (i_ret_stale[m])
          stale_map_r[i_ret_code[m][CODE_W-1:Y_W]][i_ret_code[m][Y_W-1:0]] <= 1'b1;
      end
    end
  end

  assign late_stale = busy_r && tau_r >= TAU_W'(REPLAY_SNAPSHOT) && |i_ret_stale;

  // REPLAY LIST
  // The list is taken at REPLAY_SNAPSHOT and one stripe is picked per cycle after it, well
  // before the first replay issues at cycle 204.
  logic [TILES-1:0] pending_r;
  logic [(1<<LIST_W)-1:0][TILE_W-1:0] list_r;  // entries past REPLAY_STRIPES stay unused
  logic [LIST_W-1:0] list_len_r;
  logic [TILE_W-1:0] first_pending;
  logic any_pending;
  logic picking;
  logic counting;
  logic [TILE_W-1:0] count_stripe;

  always_comb begin
    first_pending = '0;
    any_pending   = 1'b0;
    for (int s = TILES - 1; s >= 0; s--) begin
      if (pending_r[s]) begin
        first_pending = TILE_W'(s);
        any_pending   = 1'b1;
      end
    end
  end

  assign picking = busy_r && tau_r > TAU_W'(REPLAY_SNAPSHOT)
      && tau_r <= TAU_W'(REPLAY_SNAPSHOT + REPLAY_STRIPES);
  assign counting = busy_r && tau_r > TAU_W'(REPLAY_SNAPSHOT + REPLAY_STRIPES)
      && tau_r <= TAU_W'(REPLAY_SNAPSHOT + REPLAY_STRIPES + TILES);
  assign count_stripe = TILE_W'(tau_r - TAU_W'(REPLAY_SNAPSHOT + REPLAY_STRIPES + 1));

  logic [(1<<LIST_W)-1:0][TILE_W-1:0] list_nxt;
  logic [LIST_W-1:0] list_len_nxt;

  always_comb begin
    list_nxt = list_r;
    list_len_nxt = list_len_r;
    if (!i_rst_n || i_start) begin
      list_len_nxt = '0;
    end else if (picking && any_pending) begin
      list_nxt[list_len_r] = first_pending;
      list_len_nxt = list_len_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      pending_r <= '0;
    end else if (busy_r && tau_r == TAU_W'(REPLAY_SNAPSHOT)) begin
      for (int s = 0; s < TILES; s++) pending_r[s] <= retiring_second && |stale_map_r[s];
    end else if (picking && any_pending) begin
      pending_r[first_pending] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    list_r <= list_nxt;
    if (!i_rst_n) list_len_r <= '0;
    else list_len_r <= list_len_nxt;
  end

  // Stripes left in the pending set after the pick are never replayed.
  logic [UNREPLAYED_W-1:0] unreplayed_r;
  logic [UNREPLAYED_W-1:0] unreplayed_add;

  always_comb begin
    unreplayed_add = '0;
    if (counting && pending_r[count_stripe]) begin
      unreplayed_add = UNREPLAYED_W'($countones(stale_map_r[count_stripe]));
    end
    if (late_stale) unreplayed_add += UNREPLAYED_W'($countones(i_ret_stale));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unreplayed_r <= '0;
    end else begin
      unreplayed_r <= unreplayed_r + unreplayed_add - UNREPLAYED_W'(unreplayed_r != '0);
    end
  end

  assign o_unreplayed = unreplayed_r != '0;

  // ISSUE
  // The issue is registered and computed from the pass state of the next cycle, so the
  // syndrome read address leaves a flop. A replayed code's valid bit uses the stale map one
  // cycle early; the retiring set takes no delta after the first half, so it no longer moves.
  issue_t [DEC_LANES-1:0][LANE_CODES-1:0] issue_nxt;
  logic [K_W-1:0] k_base;
  assign k_base = K_W'(tau_nxt) * K_W'(LANE_CODES);

  always_comb begin
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int m = 0; m < LANE_CODES; m++) begin
        logic [K_W-1:0] k;
        logic [K_W-1:0] replay_k;
        logic [LIST_W-1:0] u;
        k = k_base + K_W'(m);
        replay_k = k - K_W'(REPLAY_FIRST_K);
        u = LIST_W'(replay_k >> Y_W);
        issue_nxt[l][m] = '0;
        if (busy_nxt && k < K_W'(STREAM_CODES)) begin
          issue_nxt[l][m].ofs   = {1'(l), k[CODE_W] ^ !jpar_nxt};
          issue_nxt[l][m].code  = k[CODE_W-1:0];
          issue_nxt[l][m].valid = set_valid_nxt[{1'(l), k[CODE_W]^!jpar_nxt}];
        end else if (busy_nxt && l == 0 && (replay_k >> Y_W) < K_W'(list_len_nxt)) begin
          issue_nxt[l][m].ofs   = '0;
          issue_nxt[l][m].code  = {list_nxt[u], replay_k[Y_W-1:0]};
          issue_nxt[l][m].valid = stale_map_r[list_nxt[u]][replay_k[Y_W-1:0]];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_issue <= '0;
    else o_issue <= issue_nxt;
  end

  // STRIPE EVENTS
  // Stripe q ends its issue at e(q) = 3q + 3 + floor(q/5). Two trailing events after the last
  // stripe carry the data-plane writes of the last two stripes.
  logic [Q_W-1:0] ev_q_r;
  logic [2:0] ev_mod5_r;  // (q + 1) mod 5 of the next event
  logic [TAU_W-1:0] ev_tau_r;
  logic ev_fire;
  logic [Q_W-1:0] q_last;
  logic q_last_known;

  assign q_last_known = tau_r > TAU_W'(REPLAY_SNAPSHOT + REPLAY_STRIPES);
  assign q_last = Q_W'(PASS_STRIPES - 1) + Q_W'(list_len_r);
  assign o_q_last = q_last;
  assign ev_fire = busy_r && tau_r == ev_tau_r && (ev_q_r < Q_W'(PASS_STRIPES)
      || (q_last_known && ev_q_r <= q_last + Q_W'(2)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ev_q_r <= '0;
      ev_mod5_r <= 3'd1;
      ev_tau_r <= TAU_W'(stripe_last(0));
      end_known_r <= 1'b0;
      end_tau_r <= '0;
    end else if (ev_fire) begin
      ev_q_r <= ev_q_r + 1'b1;
      ev_mod5_r <= ev_mod5_r == 3'd4 ? 3'd0 : ev_mod5_r + 1'b1;
      ev_tau_r <= ev_tau_r + TAU_W'(ev_mod5_r == 3'd0 ? 4 : 3);
      if (ev_q_r == q_last) begin
        end_known_r <= 1'b1;
        end_tau_r   <= tau_r + TAU_W'(PASS_TAIL);
      end
    end
  end

  always_comb begin
    logic [Q_W-1:0] u;
    o_stripe_valid = ev_fire;
    o_stripe = '0;
    u = ev_q_r - Q_W'(PASS_STRIPES);
    o_stripe.q = ev_q_r;
    o_stripe.valid = ev_q_r <= q_last || ev_q_r < Q_W'(PASS_STRIPES);
    if (ev_q_r < Q_W'(PASS_STRIPES)) begin
      o_stripe.half = ev_q_r[TILE_W];
      o_stripe.s = ev_q_r[TILE_W-1:0];
      for (int l = 0; l < DEC_LANES; l++) begin
        o_stripe.ofs[l] = {1'(l), ev_q_r[TILE_W] ^ !jpar_r};
        o_stripe.active[l] = set_valid_r[{1'(l), ev_q_r[TILE_W]^!jpar_r}];
      end
    end else begin
      o_stripe.half = 1'b1;
      o_stripe.s = u < Q_W'(REPLAY_STRIPES) ? list_r[u[LIST_W-1:0]] : '0;
      o_stripe.ofs = '0;
      o_stripe.active[0] = o_stripe.valid;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("pass started while the previous one runs");

  a_pass_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> tau_r < TAU_W'(PASS_MAX_CYCLES))
  else $error("pass longer than its budget");

  a_replay_only_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_ret_stale |-> retiring_second)
  else $error("stale report for a retiring set outside the second half");
`endif

endmodule
