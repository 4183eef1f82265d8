`timescale 1ns / 1ps

module tb_rx_out;
  import bfec_pkg::*;

  localparam int ROW_WORDS = COLS / 32;
  localparam int BEAT_WORDS = AXIS_W / 32;
  localparam int FRAME_WORDS = BEATS_PER_FRAME * BEAT_WORDS;
  localparam int PAIRS = ROWS / 2;
  localparam int PAIRS_PER_CW = OUTER_ROWS / 2;
  localparam int BUF_BEATS = 512;
  localparam int HOLD_LIMIT = BUF_BEATS - BEATS_PER_FRAME;
  localparam int OUT_BUDGET = 50;  // cycles from the last result to tlast at full rate
  localparam logic [127:0] ALIGN = 128'h37bf_42e8_1b77_6557_1f0c_8c43_8c29_6d52;
  localparam int WATCHDOG_CYCLES = 80000;

  // BENCH HELPERS (C, over the reference model)
  import "DPI-C" function void tbo_reset();
  import "DPI-C" function void tbo_next();
  import "DPI-C" function void tbo_build(
    input int unsigned seed,
    input int mfc,
    input int status,
    input int start,
    input int zero_block,
    input int bad_align
  );
  import "DPI-C" function void tbo_flip(
    input int m,
    input int i
  );
  import "DPI-C" function void tbo_flip_bit(
    input int row,
    input int col
  );
  import "DPI-C" function void tbo_correct(
    input int m,
    input int i
  );
  import "DPI-C" function int tbo_close();
  import "DPI-C" function int unsigned tbo_header(
    input int from_drained,
    input int lsb
  );
  import "DPI-C" function int tbo_expect(input int mfc);
  import "DPI-C" function void tbo_beat(
    input int k,
    output int unsigned words[BEAT_WORDS]
  );
  import "DPI-C" function void tbo_pair(
    input int p,
    output int unsigned words[2*ROW_WORDS],
    output longint syn[2]
  );

  // FRAME DESCRIPTIONS
  class frame_spec;
    int mfc;
    int status;
    bit start;
    int n_corr[OUTER_CW];  // flipped bits reported as corrections
    int n_left[OUTER_CW];  // flipped bits left unreported
    int n_wrong[OUTER_CW];  // corrections reported at bits that were not flipped
    bit fail[OUTER_CW];
    int hdr_corr;  // corrections placed in header bits of codeword 0
    int par_corr[OUTER_CW];  // corrections placed in outer parity bits
    bit bad_align;  // transmitter sends a wrong alignment word
    bit zero_block;  // loss of signal: an all-zero block
    bit mfc_flip;  // counter bit 3 flipped in the drained header and not reported
    int gap;  // idle cycles ahead of the frame
    int gap_permille;  // chance of an idle cycle between its pairs
  endclass

  class frame_exp;
    int id;
    int unsigned beat[FRAME_WORDS];
    bit tuser;
    bit chk_fail;
    bit jump;
    bit hdr_ok;
    int mfc_rx;
    int status_rx;
    bit kept;
    longint eob_cycle;
    outer_res_t res[OUTER_CW];
  endclass

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n;
  logic rx_en;
  logic drain_valid;
  drain_t drain;
  logic res_valid;
  outer_res_t res;
  logic tvalid;
  logic tready;
  logic [AXIS_W-1:0] tdata;
  logic [AXIS_KEEP_W-1:0] tkeep;
  logic tlast;
  logic tuser;
  logic [$clog2(OUTER_CW*OUTER_T+1)-1:0] ev_outer_corr;
  logic ev_frame_out;
  logic ev_frame_uncorr;
  logic ev_frame_drop;
  logic ev_chk_fail;
  logic ev_mfc_jump;
  logic [MFC_W-1:0] hdr_mfc;
  logic [STATUS_W-1:0] hdr_status;

  always #1 clk = ~clk;

  bfec_rx_out u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rx_en          (rx_en),
      .i_ram_en         (rst_n),
      .i_drain_valid    (drain_valid),
      .i_drain          (drain),
      .i_res_valid      (res_valid),
      .i_res            (res),
      .o_tvalid         (tvalid),
      .i_tready         (tready),
      .o_tdata          (tdata),
      .o_tkeep          (tkeep),
      .o_tlast          (tlast),
      .o_tuser          (tuser),
      .o_ev_outer_corr  (ev_outer_corr),
      .o_ev_frame_out   (ev_frame_out),
      .o_ev_frame_uncorr(ev_frame_uncorr),
      .o_ev_frame_drop  (ev_frame_drop),
      .o_ev_chk_fail    (ev_chk_fail),
      .o_ev_mfc_jump    (ev_mfc_jump),
      .o_hdr_mfc        (hdr_mfc),
      .o_hdr_status     (hdr_status)
  );

  // BENCH STATE
  string test_name;
  int latency;  // outer decoder latency, cycles after a codeword's last pair
  int latency_force = 0;
  int tready_mode;  // 0 high, 1 random, 2 low one cycle in eight, 3 low, 4 steered
  int tready_permille;
  longint cyc = 0;
  int errors = 0;
  int checks = 0;
  bit aborted = 1'b0;
  bit rst_release = 1'b0;  // leave reset in the cycle of the next first pair
  bit rx_release = 1'b0;  // enable the receive path in the cycle of the next first pair

  bit have_mfc = 1'b0;
  int mfc_expect = 0;
  int tx_mfc = 0;
  int frame_count = 0;
  int last_mfc = -1;
  int last_status = -1;

  // SCOREBOARD STATE
  int held = 0;
  int pkt_beats = 0;
  bit fall_beat_pending = 1'b0;
  bit closeout_pending = 1'b0;
  bit rx_en_q = 1'b0;
  bit rst_n_q = 1'b1;
  bit hold_q = 1'b0;
  logic [AXIS_W-1:0] tdata_q;
  logic [AXIS_KEEP_W-1:0] tkeep_q;
  logic tlast_q;
  logic tuser_q;
  int drops_exp = 0;
  int drops_seen = 0;
  int corr_exp = 0;
  int corr_seen = 0;
  int chk_fail_exp = 0;
  int chk_fail_seen = 0;
  int jump_exp = 0;
  int jump_seen = 0;
  int pkts = 0;
  int pkts_flagged = 0;
  int frame_out_seen = 0;
  int uncorr_seen = 0;
  int frames_out = 0;
  int closeouts = 0;
  int first_drop = -1;
  int frames_started = 0;
  int max_extra = 0;
  int held_max = 0;  // most beats held at a frame start
  int edge_accepts = 0;  // frames taken with exactly the most beats held that allows it
  int edge_drops = 0;  // frames dropped with one beat more

  frame_exp gen_q[$];  // generated, first pair not yet presented
  frame_exp exp_q[$];  // accepted, not yet out
  frame_exp drain_cur;
  int res_due_q[$];
  outer_res_t res_q[$];

  task automatic fail_check(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  function automatic bit chance(input int permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic frame_spec new_spec(input bit start);
    frame_spec sp = new;
    if (start) tx_mfc = $urandom_range(65535);
    sp.mfc = tx_mfc;
    tx_mfc = (tx_mfc + 1) % 65536;
    sp.status = $urandom_range(255);
    sp.start = start;
    for (int m = 0; m < OUTER_CW; m++) begin
      sp.n_corr[m] = ($urandom_range(1) == 0) ? 0 : $urandom_range(1, OUTER_T);
      sp.n_left[m] = 0;
      sp.n_wrong[m] = 0;
      sp.fail[m] = 1'b0;
      sp.par_corr[m] = 0;
    end
    sp.hdr_corr = 0;
    sp.bad_align = 1'b0;
    sp.zero_block = 1'b0;
    sp.mfc_flip = 1'b0;
    sp.gap = 0;
    sp.gap_permille = 0;
    return sp;
  endfunction

  // FRAME CONSTRUCTION
  // Builds the drained block, the decoder results and the expected output.
  task automatic make_frame(input frame_spec sp, output frame_exp ex);
    int pos[$];
    int reported[OUTER_CW][$];
    bit many;
    bit any_fail;
    bit align_bad;
    int mfc_used;
    int hdr_mfc_raw;
    logic [127:0] align_rx;
    int unsigned words[BEAT_WORDS];

    ex = new;
    ex.id = frame_count++;
    tbo_next();
    tbo_build($urandom, sp.mfc, sp.status, int'(sp.start), int'(sp.zero_block), int'(sp.bad_align));
    if (sp.mfc_flip) tbo_flip_bit(0, HDR_MFC_LSB + 3);

    // residual errors and what the decoder reports
    for (int m = 0; m < OUTER_CW; m++) begin
      int want;
      int hdr_want;
      want = sp.n_corr[m] + sp.n_left[m] + sp.n_wrong[m];
      hdr_want = (m == 0) ? sp.hdr_corr : 0;
      pos.delete();
      while (pos.size() < want) begin
        int i;
        bit dup;
        if (pos.size() < hdr_want) i = $urandom_range(HDR_STATUS_LSB + STATUS_W - 1);
        else if (pos.size() < hdr_want + sp.par_corr[m])
          i = $urandom_range(OUTER_N - OUTER_PAR, OUTER_N - 1);
        else i = $urandom_range(OUTER_N - 1);
        dup = 1'b0;
        foreach (pos[k]) if (pos[k] == i) dup = 1'b1;
        if (!dup) pos.push_back(i);
      end
      for (int k = 0; k < sp.n_corr[m] + sp.n_left[m]; k++) tbo_flip(m, pos[k]);
      reported[m].delete();
      for (int k = 0; k < sp.n_corr[m]; k++) reported[m].push_back(pos[k]);
      for (int k = sp.n_corr[m] + sp.n_left[m]; k < want; k++) reported[m].push_back(pos[k]);
      reported[m].shuffle();
    end

    // results, and the corrections of codewords that did not fail
    many = 1'b0;
    any_fail = 1'b0;
    for (int m = 0; m < OUTER_CW; m++) begin
      ex.res[m].cw   = $clog2(OUTER_CW)'(m);
      ex.res[m].fail = sp.fail[m];
      if (sp.fail[m]) begin
        any_fail = 1'b1;
        ex.res[m].count = 3'($urandom_range(OUTER_T));
        for (int k = 0; k < OUTER_T; k++)
        ex.res[m].pos[k] = OUTER_POS_W'($urandom_range(OUTER_N - 1));
      end else begin
        ex.res[m].count = 3'(reported[m].size());
        if (reported[m].size() > OUTER_T / 2) many = 1'b1;
        for (int k = 0; k < OUTER_T; k++) begin
          ex.res[m].pos[k] = (k < reported[m].size()) ? OUTER_POS_W'(reported[m][k])
              : OUTER_POS_W'($urandom_range(OUTER_N - 1));
        end
        for (int k = 0; k < reported[m].size(); k++) tbo_correct(m, reported[m][k]);
      end
    end

    // drained syndromes, and every row code after correction
    ex.chk_fail = tbo_close() != 0 && !sp.start;

    // header and scrambler seed
    for (int w = 0; w < 4; w++) align_rx[32*w+:32] = tbo_header(0, 32 * w);
    ex.mfc_rx = int'(tbo_header(0, HDR_MFC_LSB) & 32'hffff);
    ex.status_rx = int'(tbo_header(0, HDR_STATUS_LSB) & 32'hff);
    hdr_mfc_raw = int'(tbo_header(1, HDR_MFC_LSB) & 32'hffff);
    ex.hdr_ok = !sp.fail[0];
    ex.jump = 1'b0;
    align_bad = 1'b0;
    if (!sp.fail[0]) begin
      align_bad = align_rx != ALIGN;
      ex.jump   = have_mfc && !sp.start && ex.mfc_rx != mfc_expect;
      mfc_used  = ex.mfc_rx;
    end else begin
      mfc_used = have_mfc ? mfc_expect : hdr_mfc_raw;
    end
    have_mfc   = 1'b1;
    mfc_expect = (mfc_used + 1) % 65536;

    ex.tuser   = any_fail || align_bad || (sp.start ? many : ex.chk_fail);
    if (tbo_expect(mfc_used) != 0 && !ex.tuser) begin
      fail_check($sformatf("frame %0d: unflagged expectation differs from the sent payload", ex.id
                 ));
    end
    if (!ex.tuser) checks++;
    for (int k = 0; k < BEATS_PER_FRAME; k++) begin
      tbo_beat(k, words);
      for (int w = 0; w < BEAT_WORDS; w++) ex.beat[k*BEAT_WORDS+w] = words[w];
    end
  endtask

  // DRAIN AND RESULT DRIVERS
  task automatic idle_cycle();
    @(negedge clk);
    drain_valid = 1'b0;
  endtask

  task automatic drive_frame(input frame_spec sp);
    frame_exp ex;
    int unsigned pair_words[2*ROW_WORDS];
    longint pair_syn[2];
    make_frame(sp, ex);
    gen_q.push_back(ex);
    for (int g = 0; g < sp.gap; g++) begin
      idle_cycle();
      if (aborted) return;
    end
    for (int p = 0; p < PAIRS; p++) begin
      @(negedge clk);
      if (rst_release) begin
        rst_n = 1'b1;
        rst_release = 1'b0;
      end
      if (rx_release) begin
        rx_en = 1'b1;
        rx_release = 1'b0;
      end
      while (chance(
          sp.gap_permille
      )) begin
        drain_valid = 1'b0;
        @(negedge clk);
      end
      if (aborted) begin
        drain_valid = 1'b0;
        return;
      end
      drain_valid = 1'b1;
      drain.sob = p == 0;
      drain.eob = p == PAIRS - 1;
      drain.chk_skip = sp.start;
      drain.pair = (ROW_W - 1)'(p);
      tbo_pair(p, pair_words, pair_syn);
      for (int j = 0; j < 2; j++) begin
        for (int w = 0; w < ROW_WORDS; w++) drain.row[j][32*w+:32] = pair_words[j*ROW_WORDS+w];
        drain.syn[j] = SYN_W'(pair_syn[j]);
      end
      if (p % PAIRS_PER_CW == PAIRS_PER_CW - 1) begin
        if (latency_force != 0) latency = latency_force;
        res_due_q.push_back(int'(cyc) + 1 + latency);
        res_q.push_back(ex.res[p/PAIRS_PER_CW]);
      end
    end
  endtask

  task automatic run_stream(input int frames, input bit start);
    for (int f = 0; f < frames && !aborted; f++) drive_frame(new_spec(start && f == 0));
    idle_cycle();
  endtask

  always @(negedge clk) begin
    res_valid = 1'b0;
    if (aborted) begin
      res_due_q.delete();
      res_q.delete();
    end else if (res_q.size() != 0 && res_due_q[0] == int'(cyc) + 1) begin
      res = res_q.pop_front();
      void'(res_due_q.pop_front());
      res_valid = 1'b1;
    end
    case (tready_mode)
      0: tready = 1'b1;
      1: tready = chance(tready_permille);
      2: tready = (cyc % 8) != 7;
      4: tready = held > HOLD_LIMIT + (frames_started % 2);
      default: tready = 1'b0;
    endcase
  end

  // MONITOR AND SCOREBOARD
  task automatic epoch_reset();
    gen_q.delete();
    held = 0;
    drops_exp = 0;
    drops_seen = 0;
    corr_exp = 0;
    corr_seen = 0;
    chk_fail_exp = 0;
    chk_fail_seen = 0;
    jump_exp = 0;
    jump_seen = 0;
    have_mfc = 1'b0;
  endtask

  task automatic check_beat();
    frame_exp ex;
    int unsigned word;
    if (exp_q.size() == 0) begin
      fail_check($sformatf("beat at cycle %0d with no frame expected", cyc));
      return;
    end
    ex = exp_q[0];
    checks++;
    for (int w = 0; w < BEAT_WORDS; w++) begin
      word = tdata[32*w+:32];
      if (word != ex.beat[pkt_beats*BEAT_WORDS+w]) begin
        fail_check($sformatf(
                   "frame %0d beat %0d word %0d: got %08h expected %08h",
                   ex.id,
                   pkt_beats,
                   w,
                   word,
                   ex.beat[pkt_beats*BEAT_WORDS+w]
                   ));
        break;
      end
    end
    if (tlast != (pkt_beats == BEATS_PER_FRAME - 1))
      fail_check($sformatf("frame %0d beat %0d: tlast %0b", ex.id, pkt_beats, tlast));
    if (tkeep != ((pkt_beats == BEATS_PER_FRAME - 1) ? {80'd0, {48{1'b1}}} : {AXIS_KEEP_W{1'b1}})) begin
      fail_check($sformatf("frame %0d beat %0d: tkeep %h", ex.id, pkt_beats, tkeep));
    end
    pkt_beats++;
    if (tlast) begin
      checks++;
      if (tuser != ex.tuser)
        fail_check($sformatf("frame %0d: tuser %0b expected %0b", ex.id, tuser, ex.tuser));
      if (ex.eob_cycle >= 0 && int'(cyc - ex.eob_cycle) - latency > max_extra)
        max_extra = int'(cyc - ex.eob_cycle) - latency;
      void'(exp_q.pop_front());
      pkt_beats = 0;
      frames_out++;
    end
  endtask

  always @(posedge clk) begin
    cyc++;
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cyc);

    if (!rst_n) begin
      if (!rst_n_q && tvalid) fail_check("tvalid during reset");
      if (rst_n_q) epoch_reset();
      exp_q.delete();
      pkt_beats = 0;
      fall_beat_pending = 1'b0;
      closeout_pending = 1'b0;
    end else begin
      // AXI rules
      if (hold_q) begin
        checks++;
        if (!tvalid || {tdata, tkeep, tlast, tuser} != {tdata_q, tkeep_q, tlast_q, tuser_q}) begin
          fail_check("beat changed or withdrawn before the handshake");
        end
      end

      // frame acceptance, decided against beats held before this edge
      if (rx_en && drain_valid && drain.sob) begin
        drain_cur = gen_q.pop_front();
        drain_cur.eob_cycle = -1;
        frames_started++;
        drain_cur.kept = held <= HOLD_LIMIT;
        if (held > held_max) held_max = held;
        edge_accepts += int'(held == HOLD_LIMIT);
        edge_drops += int'(held == HOLD_LIMIT + 1);
        chk_fail_exp += int'(drain_cur.chk_fail);
        jump_exp += int'(drain_cur.jump);
        if (drain_cur.hdr_ok) begin
          last_mfc = drain_cur.mfc_rx;
          last_status = drain_cur.status_rx;
        end
        if (drain_cur.kept) begin
          held += BEATS_PER_FRAME;
          exp_q.push_back(drain_cur);
        end else begin
          drops_exp++;
          if (first_drop < 0) first_drop = drain_cur.id;
        end
      end
      if (rx_en && drain_valid && drain.eob) drain_cur.eob_cycle = cyc;
      if (rx_en && res_valid && !res.fail) corr_exp += int'(res.count);

      // output beats
      if (tvalid && tready) begin
        if (fall_beat_pending) begin
          fall_beat_pending = 1'b0;
          check_beat();
        end else if (closeout_pending) begin
          checks++;
          if (!tlast || !tuser || tdata != '0 || tkeep != '1)
            fail_check("close-out beat malformed");
          closeouts++;
          closeout_pending = 1'b0;
          pkt_beats = 0;
          if (exp_q.size() != 0) void'(exp_q.pop_front());
        end else begin
          if (!rx_en && !rx_en_q) fail_check("beat offered while the receive path is off");
          check_beat();
          if (rx_en) held--;
        end
        pkts += int'(tlast);
        pkts_flagged += int'(tlast && tuser);
      end else if (!rx_en && !rx_en_q && tvalid && !fall_beat_pending && !closeout_pending) begin
        fail_check("beat offered while the receive path is off");
      end

      // receive path switched off: frames in progress are gone
      if (!rx_en && rx_en_q) begin
        fall_beat_pending = tvalid && !tready;
        closeout_pending  = fall_beat_pending ? !tlast : pkt_beats != 0;
        while (exp_q.size() > ((fall_beat_pending || closeout_pending) ? 1 : 0))
        void'(exp_q.pop_back());
        epoch_reset();
      end

      // events
      drops_seen += int'(ev_frame_drop);
      corr_seen += int'(ev_outer_corr);
      chk_fail_seen += int'(ev_chk_fail);
      jump_seen += int'(ev_mfc_jump);
      frame_out_seen += int'(ev_frame_out);
      uncorr_seen += int'(ev_frame_uncorr);
    end

    hold_q  = rst_n && tvalid && !tready;
    tdata_q = tdata;
    tkeep_q = tkeep;
    tlast_q = tlast;
    tuser_q = tuser;
    rx_en_q = rx_en;
    rst_n_q = rst_n;
  end

  // TEST SEQUENCES
  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drain_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_drained(input int extra);
    int quiet;
    quiet = 0;
    while (quiet < extra) begin
      @(negedge clk);
      if (exp_q.size() == 0 && res_q.size() == 0 && !tvalid) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic run_list(input frame_spec list[$]);
    foreach (list[i]) drive_frame(list[i]);
    idle_cycle();
  endtask

  task automatic test_basic();
    frame_spec list[$];
    latency = 40;
    for (int f = 0; f < 11; f++) list.push_back(new_spec(f == 0));
    for (int m = 0; m < OUTER_CW; m++) list[0].n_corr[m] = $urandom_range(2);
    list[1].hdr_corr = 2;
    list[1].n_corr[0] = 3;
    list[3].par_corr[4] = 2;
    list[3].n_corr[4] = 3;
    list[6].par_corr[15] = 1;
    list[6].n_corr[15] = 1;
    run_list(list);
  endtask

  task automatic test_errors();
    frame_spec list[$];
    latency = 52;
    for (int f = 0; f < 18; f++) list.push_back(new_spec(f == 0 || f == 14 || f == 16));
    list[2].n_left[5] = 1;  // leftover error: this frame and the next are flagged
    list[5].fail[3] = 1'b1;  // uncorrectable codeword
    list[5].n_left[3] = 5;
    list[8].n_corr[9] = 1;  // wrong correction next to a right one
    list[8].n_wrong[9] = 1;
    list[11].fail[0] = 1'b1;  // header codeword lost: expected counter seeds the scrambler
    list[11].n_corr[0] = 0;
    list[11].mfc_flip = 1'b1;
    list[12].mfc = (list[11].mfc + 7) % 65536;  // counter jump
    list[13].mfc = (list[12].mfc + 1) % 65536;
    list[13].bad_align = 1'b1;  // transmitted with a wrong alignment word
    list[15].zero_block = 1'b1;  // loss of signal
    for (int m = 0; m < OUTER_CW; m++) list[15].n_corr[m] = 0;
    list[17].hdr_corr   = 3;
    list[17].n_corr[0]  = 4;
    list[9].par_corr[0] = 2;
    list[9].n_corr[0]   = 2;
    run_list(list);
  endtask

  task automatic test_first();
    frame_spec list[$];
    latency = 33;
    for (int f = 0; f < 9; f++) list.push_back(new_spec(f == 0 || f == 2 || f == 5 || f == 7));
    for (int f = 0; f < 9; f++)
      for (int m = 0; m < OUTER_CW; m++) list[f].n_corr[m] = $urandom_range(2);
    list[0].n_corr[2]  = 3;  // flagged: more than two corrections in a first frame
    list[2].n_corr[7]  = 2;  // not flagged
    list[5].n_corr[0]  = 3;  // flagged
    list[6].n_corr[15] = 4;  // not flagged: not a first frame
    list[7].n_corr[15] = 4;  // flagged
    run_list(list);
  endtask

  task automatic test_drop();
    latency = 45;
    tready_mode = 1;
    tready_permille = 350;
    run_stream(24, 1'b1);
  endtask

  task automatic test_backpressure();
    latency = 48;
    tready_mode = 2;
    run_stream(36, 1'b1);
  endtask

  // tready steered so that frames start with exactly 273 or 274 beats held
  task automatic test_boundary();
    latency = 30;
    tready_mode = 4;
    run_stream(16, 1'b1);
  endtask

  task automatic test_fullrate();
    latency = 58;
    run_stream(120, 1'b1);
  endtask

  // tready low one cycle in eight at 93% input valid: the port keeps up
  task automatic test_sustain();
    frame_spec list[$];
    latency = 44;
    tready_mode = 2;
    for (int f = 0; f < 100; f++) begin
      list.push_back(new_spec(f == 0));
      list[f].gap = 20;
    end
    run_list(list);
  endtask

  task automatic test_random();
    frame_spec list[$];
    latency = $urandom_range(16, 70);
    tready_mode = 1;
    tready_permille = $urandom_range(700, 1000);
    for (int f = 0; f < 28; f++) begin
      frame_spec sp;
      sp = new_spec(f == 0 || $urandom_range(9) == 0);
      sp.gap = ($urandom_range(2) == 0) ? $urandom_range(300) : 0;
      sp.gap_permille = ($urandom_range(3) == 0) ? 30 : 0;
      if ($urandom_range(5) == 0 && !sp.start) sp.n_left[$urandom_range(15)] = $urandom_range(1, 3);
      if ($urandom_range(7) == 0 && !sp.start) begin
        int m;
        m = $urandom_range(15);
        sp.n_wrong[m] = 1;
        if (sp.n_corr[m] == OUTER_T) sp.n_corr[m] = OUTER_T - 1;
      end
      if ($urandom_range(7) == 0) sp.fail[$urandom_range(15)] = 1'b1;
      if ($urandom_range(9) == 0) sp.mfc = $urandom_range(65535);
      list.push_back(sp);
    end
    $display("random: latency %0d, tready %0d per mille", latency, tready_permille);
    run_list(list);
  endtask

  // receive path off mid-packet, between packets, and with a held tlast beat
  task automatic test_rxen();
    int base;
    latency = 40;

    fork
      run_stream(4, 1'b1);
      begin
        wait (frames_out == 1 && pkt_beats == 100);
        @(negedge clk);
        rx_en   = 1'b0;
        aborted = 1'b1;
        repeat (40) @(negedge clk);
      end
    join
    aborted = 1'b0;
    rx_release = 1'b1;

    base = frames_started;
    fork
      run_stream(3, 1'b1);
      begin
        wait (frames_started == base + 1);
        wait (drain_valid && drain.pair == 50);
        @(negedge clk);
        if (!tvalid && pkt_beats == 0) begin
          rx_en   = 1'b0;
          aborted = 1'b1;
          repeat (20) @(negedge clk);
          rx_en = 1'b1;
        end else begin
          fail_check("between-packet disable not reached");
        end
      end
    join
    aborted = 1'b0;

    fork
      run_stream(3, 1'b1);
      begin
        wait (tvalid && tlast);
        @(negedge clk);
        tready_mode = 3;
        tready = 1'b0;
        rx_en = 1'b0;
        aborted = 1'b1;
        repeat (5) @(negedge clk);
        rx_en = 1'b1;
        repeat (10) @(negedge clk);
        tready_mode = 0;
      end
    join
    aborted = 1'b0;
    run_stream(2, 1'b1);
  endtask

  // global reset in mid-traffic, then a frame in the first cycle after it
  task automatic test_reset();
    latency = 37;
    fork
      run_stream(3, 1'b1);
      begin
        wait (frames_out == 1 && pkt_beats == 60);
        @(negedge clk);
        aborted = 1'b1;
        rst_n = 1'b0;
        drain_valid = 1'b0;
        repeat (4) @(negedge clk);
      end
    join
    aborted = 1'b0;
    rst_release = 1'b1;
    run_stream(3, 1'b1);
  endtask

  initial begin
    if (!$value$plusargs("CASE=%s", test_name)) test_name = "basic";
    tready_mode = 0;
    tready_permille = 1000;
    latency = 40;
    rst_n = 1'b0;
    rx_en = 1'b1;
    drain_valid = 1'b0;
    drain = '0;
    res_valid = 1'b0;
    res = '0;
    tbo_reset();
    reset_dut(5);

    if ($value$plusargs("LATENCY=%d", latency_force))
      $display("outer latency forced to %0d", latency_force);
    case (test_name)
      "basic": test_basic();
      "errors": test_errors();
      "first": test_first();
      "drop": test_drop();
      "backpressure": test_backpressure();
      "random": test_random();
      "boundary": test_boundary();
      "fullrate": test_fullrate();
      "sustain": test_sustain();
      "rxen": test_rxen();
      "reset": test_reset();
      default: $fatal(1, "unknown case %s", test_name);
    endcase
    tready_mode = 0;
    wait_drained(300);

    // EVENT AND HEADER CHECKS
    checks += 6;
    if (drops_seen != drops_exp)
      fail_check($sformatf("drop events %0d expected %0d", drops_seen, drops_exp));
    if (corr_seen != corr_exp)
      fail_check($sformatf("correction events %0d expected %0d", corr_seen, corr_exp));
    if (chk_fail_seen != chk_fail_exp)
      fail_check($sformatf("check failures %0d expected %0d", chk_fail_seen, chk_fail_exp));
    if (jump_seen != jump_exp)
      fail_check($sformatf("counter jumps %0d expected %0d", jump_seen, jump_exp));
    if (frame_out_seen != pkts)
      fail_check($sformatf("frame-out events %0d, packets %0d", frame_out_seen, pkts));
    if (uncorr_seen != pkts_flagged)
      fail_check($sformatf(
                 "uncorrectable events %0d, flagged packets %0d", uncorr_seen, pkts_flagged));
    if (last_mfc >= 0) begin
      checks++;
      if (hdr_mfc != MFC_W'(last_mfc) || hdr_status != STATUS_W'(last_status)) begin
        fail_check(
            $sformatf(
            "header registers %h/%h expected %h/%h", hdr_mfc, hdr_status, last_mfc, last_status));
      end
    end
    if (test_name inside {"basic", "errors", "first", "fullrate"}) begin
      checks++;
      if (max_extra > OUT_BUDGET)
        fail_check($sformatf("tlast %0d cycles after the last result", max_extra));
    end
    if (test_name == "drop" || test_name == "backpressure") begin
      checks++;
      if (drops_exp == 0) fail_check("no frame was dropped");
    end
    if (test_name == "fullrate" || test_name == "sustain") begin
      checks++;
      if (drops_exp != 0) fail_check($sformatf("%0d frames dropped", drops_exp));
    end
    if (test_name == "boundary") begin
      checks++;
      if (edge_accepts < 2 || edge_drops < 2)
        fail_check($sformatf("boundary reached %0d/%0d times", edge_accepts, edge_drops));
    end
    if (test_name == "rxen") begin
      checks++;
      if (closeouts != 1) fail_check($sformatf("%0d close-out beats, expected 1", closeouts));
    end

    $display(
        "%s: %0d frames started, %0d out, %0d dropped (first %0d), %0d flagged, %0d close-outs",
        test_name, frames_started, frames_out, drops_exp, first_drop, pkts_flagged, closeouts);
    $display(
        "%s: at most %0d beats held at a frame start; %0d frames started with %0d held, %0d with %0d",
        test_name, held_max, edge_accepts, HOLD_LIMIT, edge_drops, HOLD_LIMIT + 1);
    $display(
        "%s: tlast at most %0d cycles after the last result (latency %0d), %0d checks, %0d errors",
        test_name, max_extra, latency, checks, errors);
    if (errors == 0 && checks > 0 && frames_out > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
