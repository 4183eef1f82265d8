// Stripe records of the staircase window: decoder results, reliability lookup and veto.
module bfec_sc_win_rec
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_busy,
    input logic  [    TAU_W-1:0] i_tau,
    input logic  [      Q_W-1:0] i_q_last,
    input slot_t [PASS_SETS+1:0] i_slot_tab, // slots of j-4 .. j+1

    // stripe events at e(q), delayed here
    input logic    i_stripe_valid,
    input stripe_t i_stripe,

    // decoder results with the syndrome each decode read
    input logic     [DECODERS-1:0] i_dec_valid,
    input bch_loc_t [DECODERS-1:0] i_dec_loc,
    input syn_t     [DECODERS-1:0] i_dec_syn,

    // reliability planes of the looked-up stripe, one tile per bank
    input logic [DEC_LANES-1:0][BANKS-1:0][TILE_BITS-1:0] i_rel_row,  // tile row s of B(i)
    input logic [DEC_LANES-1:0][BANKS-1:0][TILE_BITS-1:0] i_rel_col,  // tile column s of B(i-1)

    // codes entering the commit stages (issued LAT_FEED cycles ago)
    output feed_t [DEC_LANES-1:0][LANE_CODES-1:0] o_feed,

    // commit decisions (codes issued LAT_COMMIT cycles ago)
    input logic [DEC_LANES-1:0][LANE_CODES-1:0] i_commit,

    // stripe events for the memory schedule
    output logic o_rel_rd,  // reliability read of o_rel_lanes
    output stripe_lanes_t o_rel_lanes,
    output logic o_rmw_rd,  // data read of the stripe two windows back
    output logic o_rmw_wr,  // data write of the same stripe
    output logic [WIN_SLOTS-1:0][DEC_LANES-1:0][SIDES-1:0] o_rmw_hit,  // lane and side of each slot
    output logic [TILE_W-1:0] o_rmw_s,
    output flip_code_t [DEC_LANES-1:0][STRIPE_CODES-1:0] o_rmw_codes
);

  localparam int unsigned RING = 4;
  localparam int unsigned RING_W = $clog2(RING);

  typedef struct packed {
    logic valid;
    logic cand;
    logic vetoed;
    logic commit;
    bch_loc_t loc;
    syn_t syn;
  } entry_t;

  typedef struct packed {
    logic half;
    logic [TILE_W-1:0] s;
    logic active;
    ofs_t ofs;
  } tag_t;

  entry_t [DEC_LANES-1:0][RING-1:0][STRIPE_CODES-1:0] ring_r;
  tag_t [DEC_LANES-1:0][RING-1:0] tag_r;

  // STRIPE EVENT DELAYS
  logic [RMW_WRITE:1] ev_valid_r;
  stripe_t ev_r[RMW_WRITE:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= '0;
    end else begin
      ev_valid_r <= {ev_valid_r[RMW_WRITE-1:1], i_stripe_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ev_r[1] <= i_stripe;
    for (int d = 2; d <= RMW_WRITE; d++) ev_r[d] <= ev_r[d-1];
  end

  // Reliability read and tag write at REL_READ, lookup at REL_LOOKUP.
  logic ev_rel;
  logic ev_look;
  stripe_t st_rel;
  logic [TILE_W-1:0] look_s;
  logic [RING_W-1:0] look_idx;

  assign ev_rel = ev_valid_r[REL_READ];
  assign st_rel = ev_r[REL_READ];
  assign ev_look = ev_valid_r[REL_LOOKUP] && ev_r[REL_LOOKUP].valid;
  assign look_s = ev_r[REL_LOOKUP].s;
  assign look_idx = ev_r[REL_LOOKUP].q[RING_W-1:0];

  assign o_rel_rd = ev_rel && st_rel.valid;
  assign o_rel_lanes.s = st_rel.s;
  assign o_rel_lanes.active = st_rel.active;
  assign o_rel_lanes.ofs = st_rel.ofs;

  // DECODER RESULTS INTO THE RING
  logic [K_W-1:0] k_loc;
  logic [K_W-1:0] k_commit;
  logic loc_window;

  assign k_loc = K_W'(i_tau - TAU_W'(LAT_LOC)) * K_W'(LANE_CODES);
  assign k_commit = K_W'(i_tau - TAU_W'(LAT_COMMIT)) * K_W'(LANE_CODES);
  assign loc_window = i_busy && i_tau >= TAU_W'(LAT_LOC);

  // RELIABILITY LOOKUP
  // Code y of the stripe owns row y of its row tiles and column y of its column tiles, so
  // each position picks one bit out of 512 after a bank offset of s.
  logic [DEC_LANES-1:0][STRIPE_CODES-1:0] look_vetoed;
  logic [DEC_LANES-1:0][STRIPE_CODES-1:0] look_cand;

  always_comb begin
    look_vetoed = '0;
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int y = 0; y < STRIPE_CODES; y++) begin
        logic [BANKS*TILE-1:0] row_slice;
        logic [BANKS*TILE-1:0] col_slice;
        bch_loc_t loc;
        loc = ring_r[l][look_idx][y].loc;
        for (int b = 0; b < BANKS; b++) begin
          for (int x = 0; x < TILE; x++) begin
            row_slice[TILE*b+x] = i_rel_row[l][b][TILE*y+x];
            col_slice[TILE*b+x] = i_rel_col[l][b][TILE*x+y];
          end
        end
        for (int i = 0; i < SC_T; i++) begin
          logic [BANK_W-1:0] bank;
          logic [BANK_W+Y_W-1:0] bit_idx;
          logic rel;
          bank = loc.pos[i][POS_SIDE_BIT-1:Y_W] + look_s;
          bit_idx = {bank, loc.pos[i][Y_W-1:0]};
          rel = loc.pos[i][POS_SIDE_BIT] ? row_slice[bit_idx] : col_slice[bit_idx];
          if (2'(i) < loc.count && rel) look_vetoed[l][y] = 1'b1;
        end
        if (!ring_r[l][look_idx][y].valid || loc.fail) look_vetoed[l][y] = 1'b0;
        look_cand[l][y] = ring_r[l][look_idx][y].valid && !loc.fail && loc.count != '0
            && !look_vetoed[l][y];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int m = 0; m < LANE_CODES; m++) begin
        logic [K_W-1:0] k;
        k = k_loc + K_W'(m);
        if (loc_window && (k >> Y_W) <= K_W'(i_q_last)) begin
          ring_r[l][k[Y_W+RING_W-1:Y_W]][k[Y_W-1:0]].valid <= i_dec_valid[LANE_CODES*l+m];
          ring_r[l][k[Y_W+RING_W-1:Y_W]][k[Y_W-1:0]].loc   <= i_dec_loc[LANE_CODES*l+m];
          ring_r[l][k[Y_W+RING_W-1:Y_W]][k[Y_W-1:0]].syn   <= i_dec_syn[LANE_CODES*l+m];
        end
      end
      if (ev_look) begin
        for (int y = 0; y < STRIPE_CODES; y++) begin
          ring_r[l][look_idx][y].vetoed <= look_vetoed[l][y];
          ring_r[l][look_idx][y].cand   <= look_cand[l][y];
        end
      end
      if (i_busy && i_tau >= TAU_W'(LAT_COMMIT)) begin
        for (int m = 0; m < LANE_CODES; m++) begin
          logic [K_W-1:0] k;
          k = k_commit + K_W'(m);
          if ((k >> Y_W) <= K_W'(i_q_last)) begin
            ring_r[l][k[Y_W+RING_W-1:Y_W]][k[Y_W-1:0]].commit <= i_commit[l][m];
          end
        end
      end
      if (ev_rel) begin
        tag_r[l][st_rel.q[RING_W-1:0]].half <= st_rel.half;
        tag_r[l][st_rel.q[RING_W-1:0]].s <= st_rel.s;
        tag_r[l][st_rel.q[RING_W-1:0]].active <= st_rel.valid && st_rel.active[l];
        tag_r[l][st_rel.q[RING_W-1:0]].ofs <= st_rel.ofs[l];
      end
    end
  end

  // FEED TO THE COMMIT STAGES
  // The feed is formed a cycle early from the pass cycle of the next cycle, tau + 1. A pass
  // never holds tau, and the stripe compare fails in the last cycle of a pass, so no busy bit
  // of the next cycle is needed. The first codes of a stripe are fed in the cycle after its
  // lookup, so their candidate and veto bits come from a copy of the lookup through fresh_r.
  logic [K_W-1:0] k_next;
  logic feed_go;
  feed_t [DEC_LANES-1:0][LANE_CODES-1:0] feed_nxt;
  logic [LANE_CODES-1:0][STRIPE_CODES-1:0] fresh_nxt;
  feed_t [DEC_LANES-1:0][LANE_CODES-1:0] feed_r;
  logic [LANE_CODES-1:0][STRIPE_CODES-1:0] fresh_r;
  logic [DEC_LANES-1:0][STRIPE_CODES-1:0] look_cand_r;
  logic [DEC_LANES-1:0][STRIPE_CODES-1:0] look_vetoed_r;

  assign k_next  = K_W'(i_tau - TAU_W'(LAT_FEED - 1)) * K_W'(LANE_CODES);
  assign feed_go = i_busy && i_tau >= TAU_W'(LAT_FEED - 1);

  always_comb begin
    feed_nxt  = '0;
    fresh_nxt = '0;
    for (int m = 0; m < LANE_CODES; m++) begin
      logic [K_W-1:0] k;
      logic [RING_W-1:0] idx;
      logic [Y_W-1:0] y;
      logic fed;
      logic fresh;
      k = k_next + K_W'(m);
      idx = k[Y_W+RING_W-1:Y_W];
      y = k[Y_W-1:0];
      fed = feed_go && (k >> Y_W) <= K_W'(i_q_last);
      fresh = ev_look && look_idx == idx;
      if (fed && fresh) fresh_nxt[m][y] = 1'b1;
      for (int l = 0; l < DEC_LANES; l++) begin
        if (fed && ring_r[l][idx][y].valid) begin
          feed_nxt[l][m].valid = 1'b1;
          feed_nxt[l][m].cand = !fresh && ring_r[l][idx][y].cand;
          feed_nxt[l][m].vetoed = !fresh && ring_r[l][idx][y].vetoed;
          feed_nxt[l][m].half = tag_r[l][idx].half;
          feed_nxt[l][m].ofs = tag_r[l][idx].ofs;
          feed_nxt[l][m].code = {tag_r[l][idx].s, y};
          feed_nxt[l][m].count = ring_r[l][idx][y].loc.count;
          feed_nxt[l][m].pos = ring_r[l][idx][y].loc.pos;
          feed_nxt[l][m].syn = ring_r[l][idx][y].syn;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_r  <= '0;
      fresh_r <= '0;
    end else begin
      feed_r  <= feed_nxt;
      fresh_r <= fresh_nxt;
    end
  end

  // An invalid ring entry has both bits clear, so the copy needs no valid bit.
  always_ff @(posedge i_clk) begin
    if (ev_look) begin
      look_cand_r   <= look_cand;
      look_vetoed_r <= look_vetoed;
    end
  end

  always_comb begin
    o_feed = feed_r;
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int m = 0; m < LANE_CODES; m++) begin
        o_feed[l][m].cand   = feed_r[l][m].cand || |(fresh_r[m] & look_cand_r[l]);
        o_feed[l][m].vetoed = feed_r[l][m].vetoed || |(fresh_r[m] & look_vetoed_r[l]);
      end
    end
  end

  // DATA-PLANE ACCESS OF STRIPE q - 2 IN WINDOW q
  // The record of stripe q - 2 is taken from the ring in the cycle before the read and held
  // through the write, so the memory's selects start at registers. The last codes of that
  // stripe can be decided as late as the read cycle, so the commit bits alone stay in the ring
  // and are picked by a registered one-hot index.
  logic rmw_load;
  logic [RING_W-1:0] load_idx;
  logic [WIN_SLOTS-1:0][DEC_LANES-1:0][SIDES-1:0] load_hit;
  logic rmw_rd_r;
  logic rmw_wr_r;
  logic [RING-1:0] rmw_sel_r;
  logic [WIN_SLOTS-1:0][DEC_LANES-1:0][SIDES-1:0] rmw_hit_r;
  logic [TILE_W-1:0] rmw_s_r;
  logic [DEC_LANES-1:0][STRIPE_CODES-1:0] rmw_cand_r;
  logic [DEC_LANES-1:0][STRIPE_CODES-1:0][SC_T-1:0] rmw_live_r;
  logic [DEC_LANES-1:0][STRIPE_CODES-1:0][SC_T-1:0][SC_POS_W-1:0] rmw_pos_r;

  assign rmw_load = ev_valid_r[RMW_READ-1] && ev_r[RMW_READ-1].q >= Q_W'(2);
  assign load_idx = RING_W'(ev_r[RMW_READ-1].q - Q_W'(2));

  always_comb begin
    load_hit = '0;
    for (int l = 0; l < DEC_LANES; l++) begin
      slot_t [SIDES-1:0] slot;
      slot[0] = i_slot_tab[tag_r[l][load_idx].ofs+1];
      slot[1] = i_slot_tab[tag_r[l][load_idx].ofs];
      for (int side = 0; side < SIDES; side++) begin
        for (int x = 0; x < WIN_SLOTS; x++) begin
          if (tag_r[l][load_idx].active && slot[side] == slot_t'(x)) load_hit[x][l][side] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_rd_r  <= 1'b0;
      rmw_wr_r  <= 1'b0;
      rmw_sel_r <= '0;
      rmw_hit_r <= '0;
      rmw_s_r   <= '0;
    end else begin
      rmw_rd_r <= rmw_load;
      rmw_wr_r <= rmw_rd_r;
      if (rmw_load) begin
        rmw_sel_r <= RING'(1) << load_idx;
        rmw_hit_r <= load_hit;
        rmw_s_r   <= tag_r[0][load_idx].s;
      end
    end
  end

  // The tile of a position sits in bank tile + s.
  always_ff @(posedge i_clk) begin
    if (rmw_load) begin
      for (int l = 0; l < DEC_LANES; l++) begin
        for (int y = 0; y < STRIPE_CODES; y++) begin
          rmw_cand_r[l][y] <= ring_r[l][load_idx][y].valid && ring_r[l][load_idx][y].cand;
          for (int i = 0; i < SC_T; i++) begin
            logic [SC_POS_W-1:0] p;
            logic [  BANK_W-1:0] bank;
            p = ring_r[l][load_idx][y].loc.pos[i];
            bank = p[POS_SIDE_BIT-1:Y_W] + tag_r[l][load_idx].s;
            rmw_live_r[l][y][i] <= ring_r[l][load_idx][y].valid
                && 2'(i) < ring_r[l][load_idx][y].loc.count;
            rmw_pos_r[l][y][i] <= {p[POS_SIDE_BIT], bank, p[Y_W-1:0]};
          end
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int y = 0; y < STRIPE_CODES; y++) begin
        o_rmw_codes[l][y].commit = 1'b0;
        for (int r = 0; r < RING; r++) begin
          if (rmw_sel_r[r] && ring_r[l][r][y].commit) o_rmw_codes[l][y].commit = 1'b1;
        end
        o_rmw_codes[l][y].cand = rmw_cand_r[l][y];
        o_rmw_codes[l][y].live = rmw_live_r[l][y];
        o_rmw_codes[l][y].pos  = rmw_pos_r[l][y];
      end
    end
  end

  assign o_rmw_rd  = rmw_rd_r;
  assign o_rmw_wr  = rmw_wr_r;
  assign o_rmw_hit = rmw_hit_r;
  assign o_rmw_s   = rmw_s_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rmw_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rmw_rd && o_rmw_wr))
  else $error("data read and write of two stripes in one cycle");

  // Feed selected in its own cycle from the ring and the pass state
  feed_t [DEC_LANES-1:0][LANE_CODES-1:0] feed_direct;

  always_comb begin
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int m = 0; m < LANE_CODES; m++) begin
        logic [K_W-1:0] k;
        logic [RING_W-1:0] idx;
        logic [Y_W-1:0] y;
        k = K_W'(i_tau - TAU_W'(LAT_FEED)) * K_W'(LANE_CODES) + K_W'(m);
        idx = k[Y_W+RING_W-1:Y_W];
        y = k[Y_W-1:0];
        feed_direct[l][m] = '0;
        if (i_busy && i_tau >= TAU_W'(LAT_FEED) && (k >> Y_W) <= K_W'(i_q_last)
            && ring_r[l][idx][y].valid) begin
          feed_direct[l][m].valid = 1'b1;
          feed_direct[l][m].cand = ring_r[l][idx][y].cand;
          feed_direct[l][m].vetoed = ring_r[l][idx][y].vetoed;
          feed_direct[l][m].half = tag_r[l][idx].half;
          feed_direct[l][m].ofs = tag_r[l][idx].ofs;
          feed_direct[l][m].code = {tag_r[l][idx].s, y};
          feed_direct[l][m].count = ring_r[l][idx][y].loc.count;
          feed_direct[l][m].pos = ring_r[l][idx][y].loc.pos;
          feed_direct[l][m].syn = ring_r[l][idx][y].syn;
        end
      end
    end
  end

  a_feed_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_feed == feed_direct)
  else $error("registered feed differs from the ring and pass state of its cycle");

  a_q_last_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_busy |-> i_q_last >= Q_W'(PASS_STRIPES - 1))
  else $error("last stripe below the stream stripes");

  // The replay list grows at the end of cycles 191 to 196.
  logic q_last_moves;
  assign q_last_moves = i_tau == '0 || (i_tau >= TAU_W'(REPLAY_SNAPSHOT + 2)
      && i_tau <= TAU_W'(REPLAY_SNAPSHOT + REPLAY_STRIPES + 1));

  a_q_last_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && !q_last_moves |-> $stable(
      i_q_last
  ))
  else $error("last stripe changed outside the replay pick");
`endif

endmodule
