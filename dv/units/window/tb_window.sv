// Testbench of the staircase window with its ten component decoders.
module tb_window;
  import bfec_pkg::*;

  import "DPI-C" function void bfec_sc_encode(
    input byte unsigned prev [ROWS*COLS],
    inout byte unsigned block[ROWS*COLS]
  );
  import "DPI-C" function void tbw_block_syndromes(
    input byte unsigned block[ROWS*COLS],
    output longint row_syn[ROWS],
    output longint col_syn[COLS]
  );
  import "DPI-C" function int tbw_row_code_mismatches(
    input byte unsigned prev[ROWS*COLS],
    input byte unsigned cur[ROWS*COLS],
    input longint got[ROWS]
  );
  import "DPI-C" function int tbw_reliable_flips(
    input byte unsigned got[ROWS*COLS],
    input byte unsigned rx [ROWS*COLS],
    input byte unsigned rel[ROWS*COLS]
  );
  import "DPI-C" function int tbw_block_diff(
    input byte unsigned a[ROWS*COLS],
    input byte unsigned b[ROWS*COLS],
    output int first
  );
  import "DPI-C" function void tbw_model_start(input int m);
  import "DPI-C" function void tbw_model_push(
    input int m,
    input byte unsigned bits[ROWS*COLS],
    input byte unsigned rel[ROWS*COLS],
    input int sos,
    input int start_flag,
    input int seq
  );
  import "DPI-C" function void tbw_model_flush(input int m);
  import "DPI-C" function int tbw_model_drains(input int m);
  import "DPI-C" function void tbw_model_counts(
    input int m,
    output longint counts[5]
  );
  import "DPI-C" function int tbw_model_drain_info(
    input  int m,
    input  int n,
    output int chk_skip
  );
  import "DPI-C" function int tbw_model_bit_errors(
    input int m,
    input int n,
    input byte unsigned got[ROWS*COLS],
    input int rows,
    output int first
  );
  import "DPI-C" function int tbw_model_syn_errors(
    input int m,
    input int n,
    input longint got[ROWS],
    input int rows
  );

  localparam int unsigned BLOCK_BITS = ROWS * COLS;
  localparam int unsigned MAX_BLOCKS = 24;
  localparam longint WATCHDOG_CYCLES = 40_000;

  // CLOCK, RESET AND DUT
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_blk_start;
  blk_info_t i_blk_info;
  logic i_blk_done;
  logic i_eos;
  logic i_tile_valid;
  tile_wr_t i_tile;
  logic [ROWS_PER_CYCLE-1:0] i_rsyn_valid;
  row_syn_t [ROWS_PER_CYCLE-1:0] i_rsyn;
  logic i_csyn_valid;
  col_syn_t i_csyn;
  logic o_drain_valid;
  drain_t o_drain;
  logic [$clog2(DECODERS*SC_T+1)-1:0] o_ev_flips;
  logic [$clog2(DECODERS+1)-1:0] o_ev_veto;
  logic [$clog2(DECODERS+1)-1:0] o_ev_stale;
  logic [$clog2(DECODERS+1)-1:0] o_ev_refused;
  logic o_ev_unreplayed;

  always #1 i_clk = ~i_clk;

  bfec_sc_window u_dut (
      .i_clk          (i_clk),
      .i_rst_n        ({WIN_RST_COPIES{i_rst_n}}),
      .i_blk_start    ({BLK_START_COPIES{i_blk_start}}),
      .i_blk_info     (i_blk_info),
      .i_blk_done     ({BLK_DONE_COPIES{i_blk_done}}),
      .i_eos          (i_eos),
      .i_tile_valid   (i_tile_valid),
      .i_tile         (i_tile),
      .i_rsyn_valid   (i_rsyn_valid),
      .i_rsyn         (i_rsyn),
      .i_csyn_valid   (i_csyn_valid),
      .i_csyn         (i_csyn),
      .o_drain_valid  (o_drain_valid),
      .o_drain        (o_drain),
      .o_ev_flips     (o_ev_flips),
      .o_ev_veto      (o_ev_veto),
      .o_ev_stale     (o_ev_stale),
      .o_ev_refused   (o_ev_refused),
      .o_ev_unreplayed(o_ev_unreplayed)
  );

  // BLOCKS
  // tx: transmitted bits, rx: bits as received, rel: reliability, want: expected drain.
  byte unsigned tx[MAX_BLOCKS][BLOCK_BITS];
  byte unsigned rx[MAX_BLOCKS][BLOCK_BITS];
  byte unsigned rel[MAX_BLOCKS][BLOCK_BITS];
  byte unsigned want[MAX_BLOCKS][BLOCK_BITS];
  syn_t row_syn[MAX_BLOCKS][ROWS];
  syn_t col_syn[MAX_BLOCKS][COLS];
  bit blk_sos[MAX_BLOCKS];
  bit blk_flag[MAX_BLOCKS];
  bit blk_chk_skip[MAX_BLOCKS];
  int unsigned nblocks;
  int unsigned code_errors[MAX_BLOCKS+1][ROWS];  // injected errors per code (set, code)

  byte unsigned zero_block[BLOCK_BITS];
  byte unsigned work[BLOCK_BITS];

  function automatic int unsigned bit_index(int unsigned r, int unsigned c);
    return COLS * r + c;
  endfunction

  // New block b of a stream; the first block of a stream has an all-zero predecessor.
  task automatic make_block(int unsigned b, bit sos, bit flag);
    for (int unsigned r = 0; r < ROWS; r++) begin
      for (int unsigned c = 0; c < COLS; c++) begin
        work[bit_index(r, c)] = c < INFO_COLS ? byte'($urandom_range(1)) : 8'd0;
      end
    end
    if (sos || flag || b == 0) bfec_sc_encode(zero_block, work);
    else bfec_sc_encode(tx[b-1], work);
    tx[b]   = work;
    rx[b]   = work;
    want[b] = work;
    for (int unsigned i = 0; i < BLOCK_BITS; i++) rel[b][i] = 8'd1;
    blk_sos[b] = sos;
    blk_flag[b] = flag;
    blk_chk_skip[b] = sos || flag || b == 0;
    for (int unsigned r = 0; r < ROWS; r++) code_errors[b+1][r] = 0;
  endtask

  // Flip a received bit; unreliable unless told otherwise.
  task automatic inject(int unsigned b, int unsigned r, int unsigned c, bit reliable = 1'b0);
    rx[b][bit_index(r, c)] ^= 8'd1;
    rel[b][bit_index(r, c)] = reliable;
    code_errors[b][r]++;
    code_errors[b+1][c]++;
  endtask

  // Random errors keeping every code at three or fewer.
  task automatic inject_random(int unsigned b, int unsigned count);
    int unsigned done_count;
    done_count = 0;
    while (done_count < count) begin
      int unsigned r;
      int unsigned c;
      r = $urandom_range(ROWS - 1);
      c = $urandom_range(COLS - 1);
      if (rx[b][bit_index(
              r, c
          )] == tx[b][bit_index(
              r, c
          )] && code_errors[b][r] < 3 && code_errors[b+1][c] < 3) begin
        inject(b, r, c);
        done_count++;
      end
    end
  endtask

  task automatic compute_syndromes(int unsigned b);
    longint rs[ROWS];
    longint cs[COLS];
    tbw_block_syndromes(rx[b], rs, cs);
    for (int unsigned r = 0; r < ROWS; r++) row_syn[b][r] = syn_t'(rs[r]);
    for (int unsigned c = 0; c < COLS; c++) col_syn[b][c] = syn_t'(cs[c]);
  endtask

  // INPUT SCHEDULE
  // Handoff timing: start one cycle before row pair 0, tile row R as data then reliability
  // with row pairs 8R+6 and 8R+7, done with the last row pair, 16 column groups from done.
  typedef enum int {
    EV_NONE,
    EV_START,
    EV_EOS,
    EV_RESET
  } ev_kind_e;

  typedef struct {
    int unsigned block;
    int gap_percent;  // idle cycles between row pairs
    int idle_after;  // idle cycles before the next stream item
    ev_kind_e kind;
    int cut_pair;  // row pair replaced by a one-cycle reset, -1 for none
  } item_t;

  item_t items[$];
  longint cycle = 0;

  logic [BANKS-1:0][TILE_BITS-1:0] tile_data;

  task automatic tile_row(int unsigned b, int unsigned R, bit plane);
    for (int unsigned k = 0; k < BANKS; k++) begin
      int unsigned C;
      C = (k + BANKS - R) % BANKS;
      for (int unsigned y = 0; y < TILE; y++) begin
        for (int unsigned x = 0; x < TILE; x++) begin
          int unsigned i;
          i = bit_index(TILE * R + y, TILE * C + x);
          tile_data[k][TILE*y+x] = plane ? rel[b][i][0] : rx[b][i][0];
        end
      end
    end
  endtask

  task automatic idle_inputs();
    i_blk_start = 1'b0;
    i_blk_done = 1'b0;
    i_eos = 1'b0;
    i_tile_valid = 1'b0;
    i_rsyn_valid = '0;
  endtask

  int csyn_block = -1;
  int csyn_group = 16;
  bit csyn_decoy = 1'b0;
  bit cut_pending = 1'b0;  // the next sampled reset cycle is the cut

  // One clock edge of the driver, with the column transfer running beside everything else.
  task automatic step();
    if (csyn_decoy) begin
      i_csyn_valid <= 1'b1;
      i_csyn.group <= 4'($urandom_range(15));
      for (int unsigned k = 0; k < BANKS; k++) i_csyn.syn[k] <= syn_t'({$urandom, $urandom});
      csyn_decoy = 1'b0;
    end else if (csyn_group < 16) begin
      i_csyn_valid <= 1'b1;
      i_csyn.group <= 4'(csyn_group);
      for (int unsigned k = 0; k < BANKS; k++)
      i_csyn.syn[k] <= col_syn[csyn_block][BANKS*csyn_group+k];
      csyn_group++;
    end else begin
      i_csyn_valid <= 1'b0;
    end
    @(posedge i_clk);

    // Clear the pulses with blocking writes a little after the edge. Nonblocking clears here
    // would meet the driver's own nonblocking sets in one time step, and Verilator does not
    // keep the order of two such writes from one process.
    #0.1;
    idle_inputs();
  endtask

  // One cycle of reset with a transfer on every input port, none of which may be taken.
  task automatic reset_pulse();
    i_rst_n <= 1'b0;
    cut_pending = 1'b1;
    csyn_group  = 16;
    i_blk_start <= 1'b1;
    i_blk_info <= '0;
    i_blk_done <= 1'b1;
    i_eos <= 1'b1;
    i_rsyn_valid <= '1;
    for (int unsigned w = 0; w < 2; w++) begin
      i_rsyn[w].row <= ROW_W'($urandom_range(ROWS - 1));
      i_rsyn[w].syn <= syn_t'({$urandom, $urandom});
    end
    for (int unsigned k = 0; k < BANKS; k++) begin
      for (int unsigned n = 0; n < TILE_BITS; n++) tile_data[k][n] = 1'($urandom_range(1));
    end
    i_tile_valid <= 1'b1;
    i_tile.rel <= 1'b0;
    i_tile.tile_row <= TILE_W'($urandom_range(ROWS / TILE - 1));
    i_tile.bank <= tile_data;
    csyn_decoy = 1'b1;
    step();
    i_rst_n <= 1'b1;
  endtask

  task automatic drive_block(int unsigned b, int gap_percent, int cut_pair = -1);
    i_blk_start <= 1'b1;
    i_blk_info.sos <= blk_sos[b];
    i_blk_info.start_flag <= blk_flag[b];
    step();

    // Every pass before the one that the cut will hit has ended by now.
    if (cut_pair >= 0) snapshot_events();

    for (int unsigned t = 0; t < ROWS / 2; t++) begin
      if (int'(t) == cut_pair) begin
        reset_pulse();
        return;
      end
      while (gap_percent > 0 && $urandom_range(99) < gap_percent) step();
      i_rsyn_valid <= 2'b11;
      for (int unsigned w = 0; w < 2; w++) begin
        i_rsyn[w].row <= ROW_W'(2 * t + w);
        i_rsyn[w].syn <= row_syn[b][2*t+w];
      end
      if (t % 8 >= 6) begin
        tile_row(b, t / 8, t % 8 == 7);
        i_tile_valid <= 1'b1;
        i_tile.rel <= t % 8 == 7;
        i_tile.tile_row <= TILE_W'(t / 8);
        i_tile.bank <= tile_data;
      end
      if (t == ROWS / 2 - 1) begin
        i_blk_done <= 1'b1;
        csyn_block = b;
        csyn_group = 0;
      end
      // The next block may start in the done cycle, as the handoff does at full rate.
      if (t == ROWS / 2 - 1 && items.size() != 0 && items[0].kind == EV_START
          && items[0].gap_percent == 0 && gap_percent == 0) begin
        break;
      end
      step();
    end
  endtask

  task automatic run_items();
    while (items.size() != 0) begin
      item_t it;
      it = items.pop_front();
      if (it.kind == EV_START) begin
        drive_block(it.block, it.gap_percent, it.cut_pair);
        if (it.cut_pair < 0 && !(items.size() != 0 && items[0].kind == EV_START
                                 && items[0].gap_percent == 0 && it.gap_percent == 0)) begin
          step();
        end
      end else if (it.kind == EV_EOS) begin
        while (csyn_group < 16) step();
        i_eos <= 1'b1;
        step();
      end else if (it.kind == EV_RESET) begin
        // Reset in mid-traffic: the column transfer, a pass and a drain are running.
        i_rst_n <= 1'b0;
        csyn_group = 16;
        repeat (4) step();
        i_rst_n <= 1'b1;
        step();
      end
      repeat (it.idle_after) step();
    end
  endtask

  // MONITOR
  int unsigned drained;
  int unsigned expect_order[$];
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cur_pair;
  byte unsigned got[BLOCK_BITS];
  byte unsigned prev_got[BLOCK_BITS];
  longint last_drain_cycle = -1;
  int unsigned drain_gaps = 0;
  longint ev_flips = 0;
  longint ev_veto = 0;
  longint ev_stale = 0;
  longint ev_refused = 0;
  longint ev_unreplayed = 0;
  int unsigned pass_len_max = 0;
  int unsigned pass_count = 0;
  int unsigned pass_cur = 0;
  longint got_syn[ROWS];
  bit got_chk_skip;

  // Reference windows: 0 for the blocks before a cut, 1 for the stream after it or for the whole
  // stream of a case without a cut.
  bit model_mode;
  bit has_cut;
  bit check_want;  // drained blocks must also equal the transmitted ones
  int unsigned segment;
  int model_drained[2];
  longint model_before_cut[5];  // counts of the passes that ended before the cut pass
  longint model_after_cut[5];
  longint ev_snapshot[5];
  bit after_cut;  // the cycle after the cut is being sampled
  int unsigned cut_state_hits = 0;
  string cut_target;  // what the cut cycle must hold: "queued", "commit" or "start"

  task automatic snapshot_events();
    ev_snapshot = '{ev_flips, ev_veto, ev_stale, ev_refused, ev_unreplayed};
  endtask

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic check_block(int unsigned b);
    int diff;
    int first_bad;
    diff = tbw_block_diff(got, want[b], first_bad);
    checks++;
    if (diff != 0) begin
      for (int unsigned i = 0, shown = 0; i < BLOCK_BITS && shown < 12; i++) begin
        if (got[i] != want[b][i]) begin
          $display("  block %0d row %0d col %0d: got %0d want %0d received %0d", b, i / COLS,
                   i % COLS, got[i], want[b][i], rx[b][i]);
          shown++;
        end
      end
      fail($sformatf(
           "block %0d: %0d bits differ from the expected drain, first row %0d col %0d",
           b,
           diff,
           first_bad / COLS,
           first_bad % COLS
           ));
    end
    checks++;
    if (tbw_reliable_flips(got, rx[b], rel[b]) != 0)
      fail($sformatf("block %0d: reliable bits flipped", b));
    checks++;
    if (got_chk_skip != blk_chk_skip[b])
      fail($sformatf("block %0d: chk_skip %0b", b, got_chk_skip));
    if (!blk_chk_skip[b]) begin
      int bad_syn;
      bad_syn = tbw_row_code_mismatches(prev_got, got, got_syn);
      checks++;
      if (bad_syn != 0) fail($sformatf("block %0d: %0d row-code syndromes wrong", b, bad_syn));
    end
  endtask

  // Drain n of reference window m against the first rows drained by the design.
  task automatic model_check(int unsigned m, int unsigned rows, output int seq);
    int n;
    int skip;
    int first_bad;
    int bad;
    n = model_drained[m];
    checks++;
    seq = tbw_model_drain_info(m, n, skip);
    if (seq < 0) begin
      fail($sformatf("segment %0d: drain %0d has no reference drain", m, n));
      return;
    end
    if (got_chk_skip != 1'(skip))
      fail($sformatf("block %0d: chk_skip %0b, reference %0d", seq, got_chk_skip, skip));
    bad = tbw_model_bit_errors(m, n, got, rows, first_bad);
    checks++;
    if (bad != 0) begin
      fail($sformatf(
           "block %0d: %0d of %0d rows' bits differ from the reference, first row %0d col %0d",
           seq,
           bad,
           rows,
           first_bad / COLS,
           first_bad % COLS
           ));
    end
    checks++;
    bad = tbw_model_syn_errors(m, n, got_syn, rows);
    if (bad != 0) fail($sformatf("block %0d: %0d row-code syndromes differ", seq, bad));
    if (m == 1) begin
      checks++;
      if (expect_order.size() == 0 || expect_order[0] != seq)
        fail($sformatf("block %0d drained out of order", seq));
      else void'(expect_order.pop_front());
    end
    model_drained[m]++;
  endtask

  // CUT
  // The sampled reset cycle of a cut: what it hit, the partly drained block, and a fresh start
  // of the counts for the new stream.
  always @(posedge i_clk) begin
    if (after_cut) begin
      after_cut <= 1'b0;
      checks++;
      if (o_drain_valid || o_ev_flips != 0 || o_ev_veto != 0 || o_ev_stale != 0
          || o_ev_refused != 0 || o_ev_unreplayed) begin
        fail($sformatf(
             "cycle after the reset: drain valid %0b, events %0d %0d %0d %0d %0d",
             o_drain_valid,
             o_ev_flips,
             o_ev_veto,
             o_ev_stale,
             o_ev_refused,
             o_ev_unreplayed
             ));
      end
    end
    if (!i_rst_n && cut_pending) begin
      int unsigned pending;
      bit committing;
      cut_pending = 1'b0;
      after_cut <= 1'b1;
      pending = 0;
      for (int b = 0; b < BANKS; b++) begin
        for (int e = 0; e < bfec_sc_win_pkg::DQ_DEPTH; e++)
        pending += u_dut.u_commit_sva.i_queue[b][e].valid;
        for (int i = 0; i < bfec_sc_win_pkg::DEC_LANES + bfec_sc_win_pkg::DQ_CROSS; i++)
        pending += u_dut.u_commit_sva.i_stage[b][i].valid;
      end
      committing = 1'b0;
      for (int l = 0; l < bfec_sc_win_pkg::DEC_LANES; l++) begin
        for (int k = 0; k < bfec_sc_win_pkg::LANE_CODES; k++) begin
          if (u_dut.u_commit_sva.feed_2_r[l][k].valid && u_dut.u_commit_sva.i_commit[l][k])
            committing = 1'b1;
        end
      end
      $display("cut at cycle %0d: pass busy %0b, %0d delta entries pending, commit decided %0b",
               cycle, u_dut.busy, pending, committing);
      if (cut_target == "queued" && u_dut.busy && pending != 0) cut_state_hits++;
      if (cut_target == "commit" && committing) cut_state_hits++;
      if (cut_target == "start") cut_state_hits++;
      if (model_mode && cur_pair != 0 && cur_pair < ROWS / 2) begin
        int seq;
        model_check(0, 2 * cur_pair, seq);
      end
      cur_pair = 0;
      segment  = 1;
      ev_flips <= 0;
      ev_veto <= 0;
      ev_stale <= 0;
      ev_refused <= 0;
      ev_unreplayed <= 0;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cycle <= cycle + 1;
      ev_flips <= ev_flips + o_ev_flips;
      ev_veto <= ev_veto + o_ev_veto;
      ev_stale <= ev_stale + o_ev_stale;
      ev_refused <= ev_refused + o_ev_refused;
      ev_unreplayed <= ev_unreplayed + o_ev_unreplayed;
      if (u_dut.busy) begin
        pass_cur <= pass_cur + 1;
      end else if (pass_cur != 0) begin
        pass_count <= pass_count + 1;
        if (pass_cur > pass_len_max) pass_len_max <= pass_cur;
        pass_cur <= 0;
      end
      if (o_drain_valid) begin
        if (o_drain.sob) begin
          cur_pair = 0;
          if (last_drain_cycle >= 0 && cycle != last_drain_cycle + 1) drain_gaps++;
        end
        if (o_drain.pair != 8'(cur_pair))
          fail($sformatf("drain pair %0d, expected %0d", o_drain.pair, cur_pair));
        if (o_drain.sob != (cur_pair == 0) || o_drain.eob != (cur_pair == ROWS / 2 - 1)) begin
          fail("drain sob or eob misplaced");
        end
        for (int unsigned w = 0; w < 2; w++) begin
          for (int unsigned c = 0; c < COLS; c++)
          got[bit_index(2*cur_pair+w, c)] = o_drain.row[w][c];
          got_syn[2*cur_pair+w] = longint'(o_drain.syn[w]);
        end
        got_chk_skip = o_drain.chk_skip;
        last_drain_cycle <= cycle;
        if (o_drain.eob && model_mode) begin
          int seq;
          model_check(segment, ROWS, seq);
          if (check_want && seq >= 0) check_block(seq);
          prev_got = got;
          drained++;
        end else if (o_drain.eob) begin
          if (expect_order.size() == 0) begin
            fail("a block drained that was not expected");
          end else begin
            int unsigned b;
            b = expect_order.pop_front();
            check_block(b);
            prev_got = got;
            drained++;
          end
        end
        cur_pair++;
      end
    end
  end

  // ROOM
  // With n entries queued at the start of a decision, a2 inputs in the input stage and a1
  // inputs being formed, the room is DQ_DEPTH - dec(dec(dec(n) + a2) + a1) and must never be
  // below 1. The cover is a decision that meets a full queue with both earlier decisions in
  // flight for the same bank.
  bit check_room_cover;
  int unsigned room_cover_hits = 0;
  int unsigned room_load_max;
  bit room_full_in_flight;

  function automatic int unsigned dec(int unsigned v);
    return v == 0 ? 0 : v - 1;
  endfunction

  always_comb begin
    room_load_max = 0;
    room_full_in_flight = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      int unsigned queued;
      int unsigned staged;
      int unsigned forming;
      int unsigned load;
      queued  = 0;
      staged  = 0;
      forming = 0;
      for (int e = 0; e < bfec_sc_win_pkg::DQ_DEPTH; e++)
      queued += u_dut.u_commit_sva.i_queue[b][e].valid;
      for (int i = 0; i < bfec_sc_win_pkg::DEC_LANES + bfec_sc_win_pkg::DQ_CROSS; i++) begin
        staged += u_dut.u_commit_sva.i_stage[b][i].valid;
        forming += u_dut.u_commit_sva.i_push[b][i].valid;
      end
      load = dec(dec(dec(queued) + staged) + forming);
      if (load > room_load_max) room_load_max = load;
      if (queued == bfec_sc_win_pkg::DQ_DEPTH && staged != 0 && forming != 0)
        room_full_in_flight = 1'b1;
    end
  end

  a_room_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    room_load_max < bfec_sc_win_pkg::DQ_DEPTH)
  else $error("a bank has no room left for the next decision (load %0d)", $sampled(room_load_max));

  c_full_queue_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) room_full_in_flight);

  always @(posedge i_clk) begin
    if (i_rst_n && room_full_in_flight) room_cover_hits <= room_cover_hits + 1;
  end

  // TEST CASES
  string test_case;
  int unsigned flips_expected;
  bit check_flips;
  bit check_no_refusal;
  bit check_full_rate;
  bit check_unreplayed;
  bit check_stale_min;
  bit check_veto;
  bit check_tile_writes;
  bit check_pressure;
  int unsigned tile_writes = 0;  // writes of tile (0, 31) of B(3): slot 3, bank 31, address 0
  bit twice;  // run the stream again after a reset, with input gaps, and compare
  longint unreplayed_expected;
  longint stale_min;
  int unsigned storm_pass;
  int unsigned launches = 0;

  // QUEUE PRESSURE
  // Errors of B(4) as (row, column). Every column but 200 is 7 mod 32, so the crossing deltas of
  // these row codes of set 4 land in bank 7 of set 5, and rows 135, 140, 145, 150 and 155 decide
  // in five consecutive cycles of the first half.
  localparam int unsigned PRESSURE_BANK = 7;
  localparam int unsigned PRESSURE_ERRORS[17][2] = '{
      '{135, 7},
      '{135, 39},
      '{135, 71},
      '{140, 103},
      '{140, 135},
      '{141, 200},
      '{145, 167},
      '{145, 199},
      '{145, 231},
      '{150, 263},
      '{151, 295},
      '{155, 327},
      '{156, 359},
      '{200, 391},
      '{200, 423},
      '{201, 455},
      '{201, 487}
  };

  // STALE EDGES
  // (column k of the set-4 code, row x of the set-3 code)
  localparam int unsigned STALE_PAIRS[5][2] = '{
      '{432, 40},
      '{420, 25},
      '{428, 26},
      '{507, 5},
      '{510, 6}
  };

  // FIVE INPUTS
  localparam int unsigned FIVE_ROW_COLS[4] = '{10, 130, 250, 370};  // errors of B(2) row 100
  localparam int unsigned FIVE_BLOCKER_COLS[3] = '{20, 140, 270};  // errors of B(3) row 370

  typedef enum int {
    OUT_COMMIT,
    OUT_REFUSED,
    OUT_STALE,
    OUT_DROPPED
  } outcome_e;

  outcome_e pressure_want[int unsigned];
  int unsigned peak_bank = PRESSURE_BANK;
  int peak_want = bfec_sc_win_pkg::DQ_DEPTH;  // -1 leaves the peak unchecked
  outcome_e pressure_got[int unsigned];
  int unsigned pressure_repeats = 0;
  int unsigned bank_peak = 0;

  function automatic int unsigned pressure_key(int unsigned pass, int unsigned set,
                                               int unsigned code);
    return (pass << 16) | (set << 10) | code;
  endfunction

  function automatic string pressure_name(int unsigned key);
    return $sformatf("pass %0d code (%0d, %0d)", key >> 16, (key >> 10) % 64, key % 1024);
  endfunction

  // Outcomes derived by hand from the refusal rule in bank 7. A decision's inputs merge two
  // cycles after it, so the room is 4 less what the n queued entries and the inputs a2 and a1
  // of the two decisions in flight leave then, one head leaving at the end of each cycle.
  task automatic pressure_expect();
    // Pass 4, set 4 on lane 1 of the first half.
    // issue cycle 27: room 4, own delta and three crossing targets fill it exactly
    pressure_want[pressure_key(4, 4, 135)] = OUT_COMMIT;
    // issue cycle 28: n 0, a2 0, a1 4, room 1; code 141 only touches banks 8 and 13
    pressure_want[pressure_key(4, 4, 140)] = OUT_REFUSED;
    pressure_want[pressure_key(4, 4, 141)] = OUT_COMMIT;
    // issue cycle 29: n 0, a2 4, a1 0, room 2 against three targets
    pressure_want[pressure_key(4, 4, 145)] = OUT_REFUSED;
    // issue cycle 30: n 4, a2 0, a1 0, room 3
    pressure_want[pressure_key(4, 4, 150)] = OUT_COMMIT;
    pressure_want[pressure_key(4, 4, 151)] = OUT_COMMIT;
    // issue cycle 31: n 3, a2 0, a1 2, room 2
    pressure_want[pressure_key(4, 4, 155)] = OUT_COMMIT;
    pressure_want[pressure_key(4, 4, 156)] = OUT_COMMIT;
    // issue cycle 40: empty queue, but code 201 brings the crossing targets to four
    pressure_want[pressure_key(4, 4, 200)] = OUT_COMMIT;
    pressure_want[pressure_key(4, 4, 201)] = OUT_REFUSED;

    // Pass 5 decodes set 4 at the same cycles: code 140 meets room 4, code 145 n 0, a2 0,
    // a1 2 and room 3, code 201 an empty queue.
    pressure_want[pressure_key(5, 4, 140)] = OUT_COMMIT;
    pressure_want[pressure_key(5, 4, 145)] = OUT_COMMIT;
    pressure_want[pressure_key(5, 4, 201)] = OUT_COMMIT;
  endtask

  // Outcome of every candidate at its commit decision.
  always @(posedge i_clk) begin
    if (check_pressure && i_rst_n) begin
      for (int unsigned d = 0; d < DECODERS; d++) begin
        if (u_dut.u_commit.p2_feed_r[d].valid && u_dut.u_commit.p2_feed_r[d].cand) begin
          int unsigned pass;
          int unsigned key;
          outcome_e outcome;
          pass = launches - 1;
          key = pressure_key(pass, pass - 3 + u_dut.u_commit.p2_feed_r[d].ofs,
                             u_dut.u_commit.p2_feed_r[d].code);
          if (u_dut.u_commit.commit[d]) outcome = OUT_COMMIT;
          else if (u_dut.u_commit.stale[d]) outcome = OUT_STALE;
          else if (u_dut.u_commit.refused[d]) outcome = OUT_REFUSED;
          else outcome = OUT_DROPPED;
          if (pressure_got.exists(key)) pressure_repeats++;
          pressure_got[key] = outcome;
        end
      end
      if (u_dut.dq_count[peak_bank] > bank_peak) bank_peak <= u_dut.dq_count[peak_bank];
    end
  end

  task automatic pressure_check();
    longint refused_want;
    longint stale_want;
    if (peak_want >= 0) begin
      checks++;
      if (bank_peak != peak_want)
        fail($sformatf(
             "queue %0d peaked at %0d entries, expected %0d", peak_bank, bank_peak, peak_want));
    end
    checks++;
    if (pressure_repeats != 0)
      fail($sformatf("%0d codes decided twice in a pass", pressure_repeats));
    foreach (pressure_want[key]) begin
      checks++;
      if (!pressure_got.exists(key)) begin
        fail({pressure_name(key), ": no candidate"});
      end else if (pressure_got[key] != pressure_want[key]) begin
        fail({
             pressure_name(key),
             ": ",
             pressure_got[key].name(),
             ", expected ",
             pressure_want[key].name()
             });
      end
    end
    foreach (pressure_got[key]) begin
      checks++;
      if (!pressure_want.exists(key)) begin
        fail({pressure_name(key), ": unexpected candidate, ", pressure_got[key].name()});
      end
    end
    refused_want = 0;
    stale_want   = 0;
    foreach (pressure_want[key]) begin
      if (pressure_want[key] == OUT_REFUSED) refused_want++;
      if (pressure_want[key] == OUT_STALE) stale_want++;
    end
    checks++;
    if (ev_refused != refused_want || ev_stale != stale_want) begin
      fail($sformatf(
           "%0d refused and %0d stale, expected %0d and %0d",
           ev_refused,
           ev_stale,
           refused_want,
           stale_want
           ));
    end
  endtask

  // Add a block to the stream and its expected drain.
  task automatic add_block(int unsigned b, int gap_percent = 0, int idle_after = 0,
                           bit drained_later = 1'b1);
    item_t it;
    it = '{
        block: b,
        gap_percent: gap_percent,
        idle_after: idle_after,
        kind: EV_START,
        cut_pair: -1
    };
    items.push_back(it);
    if (drained_later) expect_order.push_back(b);
  endtask

  task automatic add_reset();
    items.push_back('{block: 0, gap_percent: 0, idle_after: 0, kind: EV_RESET, cut_pair: -1});
  endtask

  task automatic add_eos(int idle_after);
    item_t it;
    it = '{block: 0, gap_percent: 0, idle_after: idle_after, kind: EV_EOS, cut_pair: -1};
    items.push_back(it);
  endtask

  // Block b driven up to the row pair that a one-cycle reset replaces.
  task automatic add_cut(int unsigned b, int cut_pair, int idle_after);
    item_t it;
    it = '{
        block: b,
        gap_percent: 0,
        idle_after: idle_after,
        kind: EV_START,
        cut_pair: cut_pair
    };
    items.push_back(it);
  endtask

  // Blocks taken whole before the cut and the blocks of the new stream after it. At full rate
  // the pass of block b starts two cycles after block b+1 starts, so the reset during row pair
  // t of block b+1 falls at tau = t - 1 of pass b.
  int unsigned before_first;
  int unsigned before_count;
  int unsigned after_first;
  int unsigned after_count;

  task automatic cut_stream(int unsigned blocks_before, int cut_tau, int idle_after,
                            int unsigned blocks_after);
    model_mode = 1'b1;
    has_cut = 1'b1;
    segment = 0;
    before_first = 0;
    before_count = blocks_before;
    after_first = blocks_before + 1;
    after_count = blocks_after;
    for (int unsigned b = 0; b < blocks_before; b++) add_block(b, 0, 0, 1'b0);
    add_cut(blocks_before, cut_tau + 1, idle_after);
    stream(after_first, after_count, 0, 0);
  endtask

  // A stream of count blocks from block 0, checked against the reference window.
  task automatic model_stream(int unsigned count);
    model_mode = 1'b1;
    segment = 1;
    before_count = 0;
    after_first = 0;
    after_count = count;
    stream(0, count, 0, 0);
  endtask

  // The refusal cases end alike: the outcome of every listed decode, the peak of one queue
  // (-1 leaves it unchecked) and the flip count, on a stream checked against the reference.
  task automatic refusal_stream(int unsigned bank, int peak, int unsigned flips);
    peak_bank = bank;
    peak_want = peak;
    check_pressure = 1'b1;
    check_flips = 1'b1;
    flips_expected = flips;
    check_want = 1'b1;
    model_stream(nblocks);
  endtask

  task automatic model_run();
    tbw_model_start(0);
    for (int unsigned b = before_first; b < before_first + before_count; b++) begin
      if (b == before_first + before_count - 1) tbw_model_counts(0, model_before_cut);
      tbw_model_push(0, rx[b], rel[b], blk_sos[b], blk_flag[b], b);
    end
    tbw_model_start(1);
    for (int unsigned b = after_first; b < after_first + after_count; b++)
      tbw_model_push(1, rx[b], rel[b], blk_sos[b], blk_flag[b], b);
    tbw_model_flush(1);
    tbw_model_counts(1, model_after_cut);
    if (tbw_model_drains(0) < 0 || tbw_model_drains(1) != int'(after_count))
      $fatal(1, "reference drained %0d and %0d blocks", tbw_model_drains(0), tbw_model_drains(1));
  endtask

  task automatic stream(int unsigned first, int unsigned count, int gap_percent, int idle_after);
    for (int unsigned b = first; b < first + count; b++) add_block(b, gap_percent);
    add_eos(idle_after);
  endtask

  // Make one code uncorrectable until three of its errors are fixed by crossing codes of the
  // next set: errors at B(b)[r][c] for the given columns, so codes (b+1, c) fix them early in
  // the pass of block b+1.
  task automatic row_blockers(int unsigned b, int unsigned r, int unsigned c0);
    for (int unsigned k = 0; k < 3; k++) inject(b, r, c0 + 100 * k);
  endtask

  // Codes of the retiring set made stale by forcing the tracker between two cycles of the
  // pass; the first REPLAY_STRIPES of their stripes are replayed.
  function automatic longint storm_unreplayed(int unsigned lo, int unsigned hi);
    int unsigned stripes[$];
    longint n;
    n = 0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      int unsigned q2;
      q2 = (ROWS + r) / 5 + 20;
      if (q2 >= lo && q2 <= hi) begin
        if (stripes.size() == 0 || stripes[$] != r / 16) stripes.push_back(r / 16);
      end
    end
    for (int unsigned r = 0; r < ROWS; r++) begin
      int unsigned q2;
      q2 = (ROWS + r) / 5 + 20;
      if (q2 >= lo && q2 <= hi && r / 16 > stripes[5]) n++;
    end
    return n;
  endfunction

  localparam int unsigned STORM_LO = 120;
  localparam int unsigned STORM_HI = 160;

  task automatic build_case();
    check_flips = 1'b0;
    check_no_refusal = 1'b0;
    check_full_rate = 1'b0;
    check_unreplayed = 1'b0;
    check_stale_min = 1'b0;
    check_veto = 1'b0;
    check_tile_writes = 1'b0;
    check_pressure = 1'b0;
    twice = 1'b0;
    model_mode = 1'b0;
    has_cut = 1'b0;
    check_want = 1'b0;
    check_room_cover = 1'b0;
    storm_pass = 0;
    case (test_case)
      "clean": begin
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        check_flips = 1'b1;
        flips_expected = 0;
      end
      "correct": begin
        nblocks = 9;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0, 1'b0);
          inject_random(b, 300);
        end
      end
      "fullrate": begin
        nblocks = 12;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0, 1'b0);
          inject_random(b, 150);
        end
        check_full_rate = 1'b1;
      end
      "stall": begin
        // A 4 x 4 square leaves four errors in each of eight codes; every bit outside the
        // square is reliable, so no decode may commit on those codes.
        nblocks = 7;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        for (int unsigned y = 0; y < 4; y++) begin
          for (int unsigned x = 0; x < 4; x++) inject(3, 100 + 37 * y, 200 + 41 * x);
        end
        for (int unsigned b = 0; b < nblocks; b++) inject_random(b, 100);
        for (int unsigned y = 0; y < 4; y++) begin
          for (int unsigned x = 0; x < 4; x++) begin
            want[3][bit_index(100+37*y, 200+41*x)] ^= 8'd1;
          end
        end
      end
      "veto": begin
        // Reliable errors, one per code, are never corrected.
        nblocks = 7;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        for (int unsigned k = 0; k < 40; k++) begin
          inject(3, 5 + 12 * k, 7 + 12 * k, 1'b1);
          want[3][bit_index(5+12*k, 7+12*k)] ^= 8'd1;
          code_errors[3][5+12*k] = 3;  // keep random errors out of the vetoed codes
          code_errors[4][7+12*k] = 3;
        end
        for (int unsigned b = 0; b < nblocks; b++) inject_random(b, 100);
        check_veto = 1'b1;
      end
      "burst": begin
        // Row 200 of B(4) all wrong: 512 column codes of set 5 with one error each, whose
        // crossing deltas all go to code (4, 200).
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        for (int unsigned c = 0; c < COLS; c++) inject(4, 200, c);
        check_flips = 1'b1;
        flips_expected = COLS;
        check_no_refusal = 1'b1;
      end
      "shared": begin
        // Pass 4 decodes (4, 511) in the first half and (3, 0) in the second, both reading one
        // error at their shared bit B(3)[0][511] and deciding in the same cycle. (4, 505) and
        // (3, 5) share B(3)[5][505] and are in flight together. Blockers keep (3, 0) and (3, 5)
        // from correcting their bit in pass 3.
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        inject(3, 0, 511);
        row_blockers(3, 0, 100);
        inject(3, 5, 505);
        row_blockers(3, 5, 110);
        check_flips = 1'b1;
        flips_expected = 8;
        check_stale_min = 1'b1;
        stale_min = 2;
      end
      "queuefull": begin
        // Bank 7 of pass 4: rows 140 and 150 of B(4) each send three crossing targets, so the
        // queue holds four entries with nothing in flight when row 167 (own delta and three
        // targets in bank 7) is decided. The room is 3 and row 167 is refused, then committed
        // in pass 5 on an empty queue. Worked out by hand from the room rule.
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        for (int unsigned k = 0; k < 3; k++) begin
          inject(4, 140, 7 + 32 * k);
          inject(4, 150, 103 + 32 * k);
          inject(4, 167, 199 + 32 * k);
        end
        pressure_want[pressure_key(4, 4, 140)] = OUT_COMMIT;
        pressure_want[pressure_key(4, 4, 150)] = OUT_COMMIT;
        pressure_want[pressure_key(4, 4, 167)] = OUT_REFUSED;
        pressure_want[pressure_key(5, 4, 167)] = OUT_COMMIT;
        check_pressure = 1'b1;
        check_flips = 1'b1;
        flips_expected = 9;
      end
      "staged": begin
        // (4, 420) flips B(3)[25][420] at decision 105 of pass 4, and (3, 25) reads that error
        // at 107 while the crossing delta waits in the queue's input stage, so (3, 25) must be
        // stale. Blockers keep (3, 25) from correcting the bit in pass 3.
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        inject(3, 25, 420);
        row_blockers(3, 25, 130);
        check_flips = 1'b1;
        flips_expected = 4;
        check_stale_min = 1'b1;
        stale_min = 1;
      end
      "tiles": begin
        // Tile (0, 31) of B(3) is written by stripe 31 of set 4 (bit B(3)[2][500], code
        // (4, 500)) and then by stripe 0 of set 3 (bit B(3)[9][505], code (3, 9)).
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        inject(3, 2, 500);
        row_blockers(3, 2, 120);
        inject(3, 9, 505);
        row_blockers(3, 9, 140);
        for (int unsigned k = 0; k < 3; k++) inject(4, 505, 130 + 100 * k);
        check_flips = 1'b1;
        flips_expected = 11;
        check_tile_writes = 1'b1;
      end
      "pressure": begin
        // Row codes of set 4 whose crossing deltas all go to bank 7 of set 5, decided in
        // consecutive cycles of pass 4 so that queue 7 fills and the refusal rule acts.
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        foreach (PRESSURE_ERRORS[e]) inject(4, PRESSURE_ERRORS[e][0], PRESSURE_ERRORS[e][1]);
        pressure_expect();
        check_pressure = 1'b1;
        check_flips = 1'b1;
        flips_expected = $size(PRESSURE_ERRORS);
      end
      "storm": begin
        // Pass 6 (sets 3 to 6, set 3 retiring in the second half) with every decision between
        // two cycles forced stale.
        nblocks = 10;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0, 1'b0);
          if (b < 2 || b > 6) inject_random(b, 100);
        end
        storm_pass = 6;
        check_unreplayed = 1'b1;
        unreplayed_expected = storm_unreplayed(STORM_LO, STORM_HI);
        check_stale_min = 1'b1;
        stale_min = 2 * (704 - 500 + 1);
      end
      "streams": begin
        // A stream of five blocks, its end and the absent passes that flush it, a new stream
        // with a header start flag in its third block.
        nblocks = 10;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0 || b == 5, b == 7);
          inject_random(b, 100);
        end
        stream(0, 5, 0, 1500);
        stream(5, 5, 0, 0);
      end
      "relock": begin
        // Three streams with no end between them, as after a relock that the handoff answers
        // by dropping the old end. The second starts in the done cycle of the first, the third
        // two cycles after the second, whose last block has input gaps.
        nblocks = 10;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0 || b == 4 || b == 6, 1'b0);
          inject_random(b, 100);
        end
        for (int unsigned b = 0; b < 5; b++) add_block(b);
        add_block(5, 20);
        stream(6, 4, 0, 0);
      end
      "relock-sliding": begin
        // A stream's end and one absent pass, a stream of one block that starts during that
        // pass, and a third stream in the done cycle of that block with no end between them.
        // Both sets of a one-block stream are invalid, so its block carries no errors.
        nblocks = 10;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0 || b == 5 || b == 6, 1'b0);
          if (b != 5) inject_random(b, 100);
        end
        stream(0, 5, 0, 400);
        add_block(5);
        stream(6, 4, 0, 0);
      end
      "reset": begin
        // Six blocks, a reset right after the last done, then a new stream of six.
        nblocks = 12;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0 || b == 6, 1'b0);
          inject_random(b, 200);
        end
        for (int unsigned b = 0; b < 6; b++) add_block(b, 0, 0, 1'b0);
        add_reset();
        stream(6, 6, 0, 0);
      end
      "reset-midpass": begin
        // Pass 6 cut at tau 60, while lane 1 decodes set 6 with its deltas queued. A new
        // stream starts 40 cycles after the reset.
        nblocks = 14;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0 || b == 8, 1'b0);
          inject_random(b, 200);
        end
        cut_stream(7, 60, 40, 6);
        cut_target = "queued";
      end
      "reset-commit": begin
        // Codes (5, 0) to (5, 2), issued at tau 102 of pass 5, commit in the cut cycle 123.
        // The new stream opens with a header start flag two cycles after the reset.
        nblocks = 12;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, b == 7);
        for (int unsigned r = 0; r < 3; r++) begin
          inject(5, r, 40 + 7 * r);
          inject(5, r, 300 + 11 * r);
        end
        for (int unsigned b = 0; b < nblocks; b++) inject_random(b, 150);
        cut_stream(6, 123, 2, 5);
        cut_target = "commit";
      end
      "reset-newblock": begin
        // Pass 6 cut at tau 5 with the column transfer of block 6 running, and the next block
        // of the same transmitted stream, without a start mark, presented in the first cycle
        // after the reset.
        nblocks = 14;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0, 1'b0);
          inject_random(b, 200);
        end
        cut_stream(7, 5, 0, 6);
        cut_target = "start";
      end
      "stale-edges": begin
        // Pass 4 pairs (4, k) and (3, x) sharing B(3)[x][k], one per edge of the tracker's
        // checks: the delta of (4, k) decided at g against X read at r and decided at c.
        // r - 3: (4, 432) at 107, (3, 40) read 110
        // r - 2: (4, 420) at 105, (3, 25) read 107
        // r - 1: (4, 428) at 106, (3, 26) read 107
        // c - 2: (4, 507) at 122, (3, 5) read 103, decided 124
        // c - 1: (4, 510) at 123, (3, 6) read 103, decided 124
        // Three more errors in each X's row of B(3) make X fail in pass 3, and codes of set 4
        // fix them early in pass 4, so X reads one error, the shared bit.
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        foreach (STALE_PAIRS[i]) begin
          inject(3, STALE_PAIRS[i][1], STALE_PAIRS[i][0]);
          row_blockers(3, STALE_PAIRS[i][1], 10 + 10 * i);
          pressure_want[pressure_key(4, 4, STALE_PAIRS[i][0])] = OUT_COMMIT;
          pressure_want[pressure_key(4, 3, STALE_PAIRS[i][1])] = OUT_STALE;
          for (int unsigned k = 0; k < 3; k++)
          pressure_want[pressure_key(4, 4, 10+10*i+100*k)] = OUT_COMMIT;
        end
        refusal_stream(PRESSURE_BANK, -1, 4 * $size(STALE_PAIRS));
      end
      "refuse-empty": begin
        // Decision 21 of pass 4 with every queue empty: (4, 0) brings three crossing targets
        // to bank 1 and commits, (4, 1) brings a fourth and is refused, then commits at
        // decision 21 of pass 5.
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        for (int unsigned k = 0; k < 3; k++) inject(4, 0, 1 + 32 * k);
        inject(4, 1, 97);
        pressure_want[pressure_key(4, 4, 0)] = OUT_COMMIT;
        pressure_want[pressure_key(4, 4, 1)] = OUT_REFUSED;
        pressure_want[pressure_key(5, 4, 1)] = OUT_COMMIT;
        refusal_stream(1, 3, 4);
      end
      "refuse-leader": begin
        // Two crossing targets led by a refused decode and by a committing one.
        // Decision 23 of pass 4: (4, 10) brings three targets to bank 3, (4, 11) leads
        // (5, 40) and is refused by a fourth target in bank 3, (4, 12) also targets (5, 40)
        // and commits, so the input for (5, 40) carries h(12) alone.
        // Decision 25: (4, 20) brings three targets to bank 5, (4, 21) leads (5, 41) and
        // commits, (4, 22) also targets (5, 41) and is refused by a fourth target in bank 5,
        // so the input carries h(21) alone.
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        for (int unsigned k = 0; k < 3; k++) begin
          inject(4, 10, 3 + 32 * k);
          inject(4, 20, 5 + 32 * k);
        end
        inject(4, 11, 99);
        inject(4, 11, 40);
        inject(4, 12, 40);
        inject(4, 21, 41);
        inject(4, 22, 101);
        inject(4, 22, 41);
        pressure_want[pressure_key(4, 4, 10)] = OUT_COMMIT;
        pressure_want[pressure_key(4, 4, 11)] = OUT_REFUSED;
        pressure_want[pressure_key(4, 4, 12)] = OUT_COMMIT;
        pressure_want[pressure_key(5, 4, 11)] = OUT_COMMIT;
        pressure_want[pressure_key(4, 4, 20)] = OUT_COMMIT;
        pressure_want[pressure_key(4, 4, 21)] = OUT_COMMIT;
        pressure_want[pressure_key(4, 4, 22)] = OUT_REFUSED;
        pressure_want[pressure_key(5, 4, 22)] = OUT_COMMIT;
        refusal_stream(3, 3, 12);
      end
      "refuse-five": begin
        // Decision 41 of pass 4 gives bank 4 five inputs with every queue empty: the own
        // deltas of (2, 100) on lane 0 and (4, 100) on lane 1, and three crossing targets of
        // (4, 100). (4, 100) must be refused and commits in pass 5. (2, 100) holds four errors
        // until pass 3 fixes three of them through set 3, and (3, 370), which shares the
        // fourth, holds four until pass 4 fixes three through set 4, so (2, 100) first commits
        // in pass 4.
        nblocks = 8;
        for (int unsigned b = 0; b < nblocks; b++) make_block(b, b == 0, 1'b0);
        foreach (FIVE_ROW_COLS[k]) inject(2, 100, FIVE_ROW_COLS[k]);
        foreach (FIVE_BLOCKER_COLS[k]) begin
          inject(3, 370, FIVE_BLOCKER_COLS[k]);
          pressure_want[pressure_key(4, 4, FIVE_BLOCKER_COLS[k])] = OUT_COMMIT;
        end
        for (int unsigned k = 0; k < 3; k++) begin
          inject(4, 100, 4 + BANKS * k);
          pressure_want[pressure_key(3, 3, FIVE_ROW_COLS[k])] = OUT_COMMIT;
        end
        pressure_want[pressure_key(4, 2, 100)] = OUT_COMMIT;
        pressure_want[pressure_key(4, 4, 100)] = OUT_REFUSED;
        pressure_want[pressure_key(5, 4, 100)] = OUT_COMMIT;
        refusal_stream(4, 4, 10);
      end
      "pressure-random": begin
        // Errors of each block in random rows of two windows of 60 rows, in the columns of
        // bank 7 for the first and bank 20 for the second, so that the row codes of a window
        // bring several crossing targets to one queue in every decision for twelve cycles.
        nblocks = 10;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0, 1'b0);
          for (int unsigned n = 0; n < 200; n++) begin
            int unsigned window;
            int unsigned r;
            int unsigned c;
            window = $urandom_range(1);
            r = (window ? 300 : 100) + $urandom_range(59);
            c = (window ? 20 : 7) + BANKS * $urandom_range(COLS / BANKS - 1);
            if (rx[b][bit_index(
                    r, c
                )] == tx[b][bit_index(
                    r, c
                )] && code_errors[b][r] < 3 && code_errors[b+1][c] < 3) begin
              inject(b, r, c);
            end
          end
        end
        check_room_cover = 1'b1;
        model_stream(nblocks);
      end
      "gaps": begin
        nblocks = 6;
        for (int unsigned b = 0; b < nblocks; b++) begin
          make_block(b, b == 0, 1'b0);
          inject_random(b, 300);
        end
        twice = 1'b1;
      end
      default: begin
        $fatal(1, "unknown case %s", test_case);
      end
    endcase
  endtask

  always @(posedge i_clk) begin
    if (i_rst_n && u_dut.u_mem.ce[3][31] && u_dut.u_mem.we[3][31] && u_dut.u_mem.addr[3][31] == '0
        && !i_tile_valid) begin
      tile_writes <= tile_writes + 1;
    end
  end

  // STORM FORCE
  always @(posedge i_clk) begin
    if (i_rst_n && u_dut.launch) launches <= launches + 1;
  end

  // Force the commit stage's input port, a net. Verilator keeps a released variable at its
  // forced value until the driving process runs again, which on u_dut.query_bit stretched the
  // storm by one cycle (ten more stale decodes).
  always @(negedge i_clk) begin
    if (storm_pass != 0 && launches == storm_pass + 1 && u_dut.busy
        && u_dut.tau >= STORM_LO && u_dut.tau <= STORM_HI) begin
      force u_dut.u_commit.i_query_bit = '1;
    end else begin
      release u_dut.u_commit.i_query_bit;
    end
  end

  // RUN
  longint run_events[2][4];

  task automatic run_stream(int gap_percent, int unsigned run);
    cycle = 0;
    drained = 0;
    last_drain_cycle = -1;
    ev_flips = 0;
    ev_veto = 0;
    ev_stale = 0;
    ev_refused = 0;
    ev_unreplayed = 0;
    if (items.size() == 0) begin
      for (int unsigned b = 0; b < nblocks; b++) add_block(b, gap_percent);
      add_eos(0);
    end
    i_rst_n <= 1'b0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);
    run_items();
    while (expect_order.size() != 0 && cycle < WATCHDOG_CYCLES) step();
    repeat (300) step();
    run_events[run] = '{ev_flips, ev_veto, ev_stale, ev_refused};
    checks++;
    if (expect_order.size() != 0) fail($sformatf("%0d blocks never drained", expect_order.size()));
    expect_order.delete();
    $display("window %s run %0d: %0d blocks drained, %0d passes, longest pass %0d cycles",
             test_case, run, drained, pass_count, pass_len_max);
    $display("events: flips %0d, vetoes %0d, stale %0d, refused %0d, unreplayed %0d", ev_flips,
             ev_veto, ev_stale, ev_refused, ev_unreplayed);
  endtask

  initial begin
    int reference_drains;
    if (!$value$plusargs("case=%s", test_case)) test_case = "clean";
    for (int unsigned i = 0; i < BLOCK_BITS; i++) zero_block[i] = 8'd0;
    idle_inputs();
    i_csyn_valid = 1'b0;
    i_blk_info = '0;
    i_tile = '0;
    i_rsyn = '0;
    i_csyn = '0;
    build_case();
    for (int unsigned b = 0; b < nblocks; b++) compute_syndromes(b);
    if (model_mode) model_run();
    run_stream(0, 0);
    if (twice) begin
      run_stream(30, 1);
      checks++;
      if (run_events[0] != run_events[1]) fail("events differ between full rate and gapped input");
    end

    checks++;
    if (pass_len_max > PASS_MAX_CYCLES) fail($sformatf("pass took %0d cycles", pass_len_max));
    if (check_flips) begin
      checks++;
      if (ev_flips != flips_expected)
        fail($sformatf("%0d flips, expected %0d", ev_flips, flips_expected));
    end
    if (check_no_refusal) begin
      checks++;
      if (ev_refused != 0) fail($sformatf("%0d refused commits", ev_refused));
    end
    if (check_full_rate) begin
      checks++;
      if (drain_gaps != 0) fail($sformatf("%0d gaps between drained blocks", drain_gaps));
    end
    if (check_unreplayed) begin
      checks++;
      if (ev_unreplayed != unreplayed_expected) begin
        fail($sformatf("%0d unreplayed, expected %0d", ev_unreplayed, unreplayed_expected));
      end
    end
    if (check_stale_min) begin
      checks++;
      if (ev_stale < stale_min)
        fail($sformatf("%0d stale decodes, expected at least %0d", ev_stale, stale_min));
    end
    if (check_tile_writes) begin
      checks++;
      if (tile_writes != 2)
        fail($sformatf("tile (0, 31) of B(3) written %0d times, expected 2", tile_writes));
    end
    if (check_veto) begin
      checks++;
      if (ev_veto == 0) fail("no decode was vetoed");
    end
    if (check_pressure) pressure_check();
    if (has_cut) begin
      checks++;
      if (cut_state_hits != 1) fail($sformatf("the reset did not hit the %s state", cut_target));
      checks++;
      if (ev_snapshot != model_before_cut)
        fail($sformatf("events before the cut %p, reference %p", ev_snapshot, model_before_cut));
      $display("before the reset %0d blocks drained in whole or part, %0d in the reference",
               model_drained[0], tbw_model_drains(0));
    end
    if (check_room_cover) begin
      checks++;
      if (room_cover_hits == 0)
        fail("no decision met a full queue with both earlier decisions in flight");
      $display("a full queue with both earlier decisions in flight in %0d cycles", room_cover_hits);
    end
    if (model_mode) begin
      snapshot_events();
      checks++;
      if (ev_snapshot != model_after_cut) begin
        fail($sformatf("event totals %p, reference %p", ev_snapshot, model_after_cut));
      end
      reference_drains = tbw_model_drains(1);
      checks++;
      if (model_drained[1] != reference_drains) begin
        fail($sformatf(
             "%0d blocks drained after the reset, reference %0d", model_drained[1], reference_drains
             ));
      end
    end
    if (errors == 0 && checks != 0) $display("TEST PASSED (%0d checks)", checks);
    else $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #(4 * WATCHDOG_CYCLES + 1000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
