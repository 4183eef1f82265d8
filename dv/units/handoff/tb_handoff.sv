module tb_handoff;
  import bfec_pkg::*;

  import "DPI-C" function longint bfec_sc_syndrome(input byte unsigned bits[SC_N]);

  // INTERFACE TIMING, cycles after the release of a row pair or the arrival of a word
  localparam int LAT_START = 2;
  localparam int LAT_DATA_TILE = 2;
  localparam int LAT_REL_TILE = 3;
  localparam int LAT_RSYN = 3;
  localparam int LAT_DONE = 3;
  localparam int LAT_CSYN = 3;
  localparam int LAT_EOS = 19;
  localparam int LAT_CORR = 4;

  localparam int RUN_MAX = 15;  // runs are counted up to this length at a boundary
  localparam int MAX_DEC_LAT = 40;

  localparam int GROUPS = COLS / BANKS;
  localparam int CODES_PER_FRAME = CW_PER_FRAME;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam logic [START_W-1:0] PATTERN = 16'haaaa;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n;
  rx_cfg_t cfg;
  logic valid;
  word_tag_t tag;
  logic eos;
  ldpc_cw_t [CW_PER_CYCLE-1:0] cw;
  logic llr_valid;
  llr_t [LANES-1:0] llr;

  logic [BLK_START_COPIES-1:0] blk_start;
  blk_info_t blk_info;
  logic [BLK_DONE_COPIES-1:0] blk_done;
  logic eos_out;
  logic tile_valid;
  tile_wr_t tile;
  logic [ROWS_PER_CYCLE-1:0] rsyn_valid;
  row_syn_t [ROWS_PER_CYCLE-1:0] rsyn;
  logic csyn_valid;
  col_syn_t csyn;
  logic [$clog2(CW_PER_CYCLE*INNER_K+1)-1:0] ev_inner_corr;

  always #1 clk = ~clk;

  bfec_handoff u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cfg(cfg),
      .i_valid(valid),
      .i_tag(tag),
      .i_eos(eos),
      .i_cw(cw),
      .i_llr_valid(llr_valid),
      .i_llr(llr),
      .o_blk_start(blk_start),
      .o_blk_info(blk_info),
      .o_blk_done(blk_done),
      .o_eos(eos_out),
      .o_tile_valid(tile_valid),
      .o_tile(tile),
      .o_rsyn_valid(rsyn_valid),
      .o_rsyn(rsyn),
      .o_csyn_valid(csyn_valid),
      .o_csyn(csyn),
      .o_ev_inner_corr(ev_inner_corr)
  );

  // EXPECTED BLOCKS AND STREAMS
  class ho_block;
    int serial;
    bit sos;
    bit [START_W-1:0] field;
    bit start_flag;
    bit [COLS-1:0] hard[ROWS];
    bit [COLS-1:0] rel[ROWS];

    // progress seen at the outputs
    int start_cycle = -1;
    int done_cycle = -1;
    int rows_seen = 0;
    int tiles_seen = 0;
    int groups_seen = 0;
    int last_group_cycle = -1;
    bit aborted = 1'b0;  // cut by a reset
  endclass

  class ho_stream;
    rx_cfg_t cfg;
    int frames;
    int gap_pct;  // chance of an idle cycle before a word
    int unsigned unsat[];
    bit [INNER_N-1:0] sat[];  // saturated channel LLRs of each codeword, line order
    bit burst[];
    ho_block blocks[];
  endclass

  typedef struct {
    int serial;
    int word;
    int corr;
  } word_info_t;

  typedef struct {
    int serial;
    int word;
  } row_ev_t;

  typedef struct {
    int serial;
    int tile_row;
    bit rel;
  } tile_ev_t;

  typedef struct {
    int serial;
    int group;
  } csyn_ev_t;

  ho_block blocks[int];
  int next_serial = 0;
  word_info_t words_sent[$];

  int exp_start[int];
  row_ev_t exp_rsyn[int];
  tile_ev_t exp_tile[int];
  int exp_done[int];
  csyn_ev_t exp_csyn[int];
  int exp_eos[int];
  int exp_corr[int];

  // check counters
  int checks = 0;
  int errors = 0;
  int n_start = 0;
  int n_rows = 0;
  int n_tiles = 0;
  int n_done = 0;
  int n_groups = 0;
  int n_eos = 0;
  int n_eos_dropped = 0;
  int drops_predicted = -1;  // set by a case that counts its own stream switches
  int n_corr_words = 0;
  int n_flags_set = 0;
  int n_flags_clear = 0;
  int n_burst_cw = 0;
  int n_reliable_cw = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // REFERENCE COMPUTATIONS
  function automatic longint row_syndrome(ho_block b, int r);
    byte unsigned bits[SC_N];
    for (int p = 0; p < COLS; p++) bits[p] = 0;
    for (int c = 0; c < COLS; c++) bits[COLS+c] = b.hard[r][c];
    return bfec_sc_syndrome(bits);
  endfunction

  function automatic longint col_syndrome(ho_block b, int c);
    byte unsigned bits[SC_N];
    for (int p = 0; p < ROWS; p++) bits[p] = b.hard[p][c];
    for (int p = 0; p < COLS; p++) bits[ROWS+p] = 0;
    return bfec_sc_syndrome(bits);
  endfunction

  function automatic int field_mismatches(bit [START_W-1:0] field);
    int n = 0;
    for (int i = 0; i < START_W; i++) n += int'(field[i] != PATTERN[i]);
    return n;
  endfunction

  // STIMULUS
  rx_cfg_t cfg_base;
  string   case_name;

  function automatic rx_cfg_t make_cfg(int thresh, int n_burst);
    rx_cfg_t c;
    c = RX_CFG_DEF;
    c.rel_thresh = REL_THRESH_W'(thresh);
    c.n_burst = UNSAT_W'(n_burst);
    return c;
  endfunction

  // Start field of a frame: the pattern with a few flipped bits, or a zero field with an
  // optional run of inverted bits.
  function automatic bit [START_W-1:0] pattern_with(int mismatches);
    bit [START_W-1:0] field;
    bit [START_W-1:0] flipped;
    field   = PATTERN;
    flipped = '0;
    while ($countones(flipped) < mismatches) flipped[$urandom_range(START_W-1, 0)] = 1'b1;
    return field ^ flipped;
  endfunction

  function automatic bit [START_W-1:0] zero_with_run(int length);
    bit [START_W-1:0] field;
    int first;
    field = '0;
    first = $urandom_range(START_W - length, 0);
    for (int i = 0; i < length; i++) field[first+i] = 1'b1;
    return field;
  endfunction

  function automatic bit [INNER_N-1:0] run_at(int first, int length);
    bit [INNER_N-1:0] run;
    run = '0;
    for (int n = first; n < first + length && n < INNER_N; n++) run[n] = 1'b1;
    return run;
  endfunction

  // Saturation pattern of one codeword: AWGN-like scatter, none, a run near the burst length
  // inside the codeword or at one of its ends, or a long run.
  function automatic bit [INNER_N-1:0] random_sat(int n_burst);
    bit [INNER_N-1:0] sat;
    int pick;
    int length;
    int level;
    level = (n_burst > 0 && n_burst <= RUN_MAX) ? n_burst : 10;
    sat   = '0;
    pick  = $urandom_range(99, 0);
    if (pick < 55) begin
      for (int n = 0; n < INNER_N; n++) sat[n] = $urandom_range(9, 0) < 3;
    end else if (pick < 70) begin
      sat = '0;
    end else if (pick < 80) begin
      length = level - 2 + $urandom_range(4, 0);
      if (length < 1) length = 1;
      sat = run_at($urandom_range(INNER_N - length - 1, 1), length);
    end else if (pick < 92) begin
      length = $urandom_range(level + 2, 1);
      if ($urandom_range(1, 0) == 1) sat = run_at(0, length);
      else sat = run_at(INNER_N - length, length);
      if ($urandom_range(3, 0) == 0) sat |= run_at($urandom_range(INNER_N - 1, 0), 4);
    end else if (pick < 97) begin
      length = $urandom_range(INNER_N, 16);
      sat = run_at($urandom_range(INNER_N - length, 0), length);
    end else begin
      sat = '1;
    end
    return sat;
  endfunction

  function automatic llr_t sat_llr(bit saturated);
    int pick;
    pick = $urandom_range(2, 0);
    if (saturated) return (pick == 0) ? llr_t'(15) : ((pick == 1) ? llr_t'(-15) : llr_t'(-16));
    if (pick == 0) return ($urandom_range(1, 0) == 1) ? llr_t'(14) : llr_t'(-14);
    return llr_t'($urandom_range(28, 0) - 14);
  endfunction

  function automatic ho_stream new_stream(rx_cfg_t c, int frames, int gap_pct);
    ho_stream s;
    s = new;
    s.cfg = c;
    s.frames = frames;
    s.gap_pct = gap_pct;
    s.unsat = new[frames * CODES_PER_FRAME];
    s.sat = new[frames * CODES_PER_FRAME];
    s.burst = new[frames * CODES_PER_FRAME];
    s.blocks = new[frames];
    for (int i = 0; i < frames * CODES_PER_FRAME; i++) begin
      int pick;
      pick = $urandom_range(99, 0);
      if (pick < 90) s.unsat[i] = $urandom_range(UNSAT_HEAVY - 2, 0);
      else if (pick < 97) s.unsat[i] = $urandom_range(UNSAT_HEAVY + 1, UNSAT_HEAVY - 1);
      else s.unsat[i] = $urandom_range(INNER_M, 0);
      s.sat[i] = random_sat(c.n_burst);
    end
    for (int f = 0; f < frames; f++) begin
      s.blocks[f] = new;
      s.blocks[f].serial = next_serial;
      next_serial++;
      s.blocks[f].sos = (f == 0);
      if (f == 0 || $urandom_range(3, 0) == 0)
        s.blocks[f].field = pattern_with($urandom_range(4, 0));
      else if ($urandom_range(1, 0) == 1)
        s.blocks[f].field = zero_with_run($urandom_range(START_W, 1));
      else s.blocks[f].field = '0;
      blocks[s.blocks[f].serial] = s.blocks[f];
    end
    return s;
  endfunction

  function automatic int longest_run(bit [INNER_N-1:0] sat);
    int best;
    int current;
    best = 0;
    current = 0;
    for (int n = 0; n < INNER_N; n++) begin
      current = sat[n] ? current + 1 : 0;
      if (current > best) best = current;
    end
    return best;
  endfunction

  function automatic int start_run(bit [INNER_N-1:0] sat);
    int length;
    length = 0;
    while (length < INNER_N && sat[length]) length++;
    return length;
  endfunction

  function automatic int end_run(bit [INNER_N-1:0] sat);
    int length;
    length = 0;
    while (length < INNER_N && sat[INNER_N-1-length]) length++;
    return length;
  endfunction

  function automatic int capped(int length);
    return (length > RUN_MAX) ? RUN_MAX : length;
  endfunction

  // Codewords i and i+1 share a boundary with saturated runs that add up to the burst length.
  function automatic bit boundary_run(ho_stream s, int i);
    int tail;
    int head;
    tail = end_run(s.sat[i]);
    head = start_run(s.sat[i+1]);
    return tail > 0 && head > 0 && capped(tail) + capped(head) >= int'(s.cfg.n_burst);
  endfunction

  // The burst rule over the whole stream in line order, after any directed edits.
  function automatic void mark_bursts(ho_stream s);
    int n;
    int r;
    n = s.frames * CODES_PER_FRAME;
    r = s.cfg.n_burst;
    for (int i = 0; i < n; i++) begin
      bit hit;
      hit = s.unsat[i] >= UNSAT_HEAVY;
      if (i > 0) hit |= s.unsat[i-1] >= UNSAT_HEAVY;
      if (i < n - 1) hit |= s.unsat[i+1] >= UNSAT_HEAVY;
      if (r == 0) hit = 1'b1;
      if (r > 0 && r <= RUN_MAX) begin
        hit |= longest_run(s.sat[i]) >= r;
        if (i > 0) hit |= boundary_run(s, i - 1);
        else hit |= start_run(s.sat[i]) > 0;
        if (i < n - 1) hit |= boundary_run(s, i);
        else hit |= end_run(s.sat[i]) > 0;
      end
      s.burst[i] = hit;
    end
    for (int f = 0; f < s.frames; f++) begin
      ho_block b;
      b = s.blocks[f];
      b.start_flag = field_mismatches(b.field) <= int'(START_MAX_MISMATCH);
    end
  endfunction

  function automatic post_t random_post(int thresh);
    int pick;
    int magnitude;
    pick = $urandom_range(99, 0);
    if (pick < 40) magnitude = $urandom_range(127, 0);
    else if (pick < 75) magnitude = thresh - 2 + $urandom_range(3, 0);
    else if (pick < 85) magnitude = 127;
    else magnitude = $urandom_range(3, 0);
    if (magnitude < 0) magnitude = 0;
    if (magnitude > 127) magnitude = 127;
    return post_t'(($urandom_range(1, 0) == 1) ? -magnitude : magnitude);
  endfunction

  // INNER DECODER STAND-IN
  // The stimulus drives the decoder's input side. The decoded word, its tag and eos reach the
  // handoff dec_lat cycles later, and a reset drops what is in flight, as in the decoder.
  int dec_lat = 19;
  logic st_valid;
  word_tag_t st_tag;
  logic st_eos;
  ldpc_cw_t [CW_PER_CYCLE-1:0] st_cw;
  logic pipe_valid[MAX_DEC_LAT];
  logic pipe_eos[MAX_DEC_LAT];
  word_tag_t pipe_tag[MAX_DEC_LAT];
  ldpc_cw_t [CW_PER_CYCLE-1:0] pipe_cw[MAX_DEC_LAT];

  always @(posedge clk) begin
    for (int i = MAX_DEC_LAT - 1; i > 0; i--) begin
      pipe_valid[i] <= rst_n && pipe_valid[i-1];
      pipe_eos[i]   <= rst_n && pipe_eos[i-1];
      pipe_tag[i]   <= pipe_tag[i-1];
      pipe_cw[i]    <= pipe_cw[i-1];
    end
    pipe_valid[0] <= rst_n && st_valid;
    pipe_eos[0]   <= rst_n && st_eos;
    pipe_tag[0]   <= st_tag;
    pipe_cw[0]    <= st_cw;
  end

  assign valid = pipe_valid[dec_lat-1];
  assign eos   = pipe_eos[dec_lat-1];
  assign tag   = pipe_tag[dec_lat-1];
  assign cw    = pipe_cw[dec_lat-1];

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      st_valid  = 1'b0;
      st_eos    = 1'b0;
      llr_valid = 1'b0;
      st_tag    = word_tag_t'($urandom);
      for (int w = 0; w < CW_PER_CYCLE; w++) begin
        st_cw[w].unsat = UNSAT_W'($urandom);
        for (int k = 0; k < INNER_K; k += 32) st_cw[w].ch_sign[k+:32] = $urandom;
        for (int k = 0; k < INNER_K; k += 4) st_cw[w].post[k+:4] = $urandom;
      end
      for (int l = 0; l < LANES; l += 6) llr[l+:6] = $urandom;
    end
  endtask

  task automatic drive_word(ho_stream s, int f, int t);
    ldpc_cw_t [CW_PER_CYCLE-1:0] word;
    llr_t [LANES-1:0] word_llr;
    ho_block b;
    word_info_t info;
    int corr;
    b = s.blocks[f];
    corr = 0;
    for (int w = 0; w < CW_PER_CYCLE; w++) begin
      int line_cw;
      int row;
      int col0;
      line_cw = f * CODES_PER_FRAME + t * CW_PER_CYCLE + w;
      row = ROWS_PER_CYCLE * t + w / 2;
      col0 = INNER_K * (w % 2);
      word[w].unsat = UNSAT_W'(s.unsat[line_cw]);
      for (int n = 0; n < INNER_N; n++) word_llr[INNER_N*w+n] = sat_llr(s.sat[line_cw][n]);
      if (s.burst[line_cw]) n_burst_cw++;
      else n_reliable_cw++;
      for (int k = 0; k < INNER_K; k++) begin
        post_t p;
        int magnitude;
        bit sign;
        p = random_post(s.cfg.rel_thresh);
        if (t == 0 && w == 0 && k >= HDR_START_LSB && k < HDR_START_LSB + START_W) begin
          magnitude = (p < 0) ? -p : p;
          p = post_t'(b.field[k-HDR_START_LSB] ? -magnitude : magnitude);
          if (magnitude == 0 && b.field[k-HDR_START_LSB]) p = -1;
        end
        sign = p < 0;
        word[w].post[k] = p;
        word[w].ch_sign[k] = ($urandom_range(9, 0) == 0) ? !sign : sign;
        corr += int'(word[w].ch_sign[k] != sign);
        b.hard[row][col0+k] = sign;
        magnitude = (p < 0) ? -p : p;
        b.rel[row][col0+k] = (magnitude >= s.cfg.rel_thresh) && !s.burst[line_cw];
      end
    end
    info.serial = b.serial;
    info.word   = t;
    info.corr   = corr;
    @(negedge clk);
    words_sent.push_back(info);
    st_valid = 1'b1;
    st_eos = 1'b0;
    st_tag.sof = t == 0;
    st_tag.sos = b.sos;
    st_tag.word = WORD_IDX_W'(t);
    st_cw = word;
    llr_valid = 1'b1;
    llr = word_llr;
  endtask

  task automatic drive_eos();
    @(negedge clk);
    st_valid  = 1'b0;
    st_eos    = 1'b1;
    llr_valid = 1'b0;
  endtask

  task automatic run_stream(ho_stream s, bit with_eos);
    mark_bursts(s);
    @(negedge clk);
    cfg = s.cfg;
    idle(1);
    for (int f = 0; f < s.frames; f++) begin
      for (int t = 0; t < FRAME_CYCLES; t++) begin
        while ($urandom_range(99, 0) < s.gap_pct) idle(($urandom_range(9, 0) == 0) ? 20 : 1);
        drive_word(s, f, t);
      end
    end
    if (with_eos) begin
      idle($urandom_range(2, 0));
      drive_eos();
      idle(dec_lat + 1);
    end
  endtask

  // MONITOR
  int cycle = 0;
  bit monitor_on = 1'b0;
  bit held = 1'b0;
  word_info_t held_info;
  int last_done_cycle = -1;
  ho_block open_block;

  // A block start drops every end of stream that would leave in its cycle or later.
  function automatic void drop_ends_from(int first);
    int keys[$];
    foreach (exp_eos[k]) if (k >= first) keys.push_back(k);
    foreach (keys[i]) exp_eos.delete(keys[i]);
    n_eos_dropped += keys.size();
  endfunction

  function automatic void schedule_release(word_info_t info, int now);
    int t;
    t = info.word;
    if (t == 0) begin
      if (exp_start.exists(now + LAT_START)) fail("two block starts in one cycle");
      exp_start[now+LAT_START] = info.serial;
      drop_ends_from(now + LAT_START);
    end
    exp_rsyn[now+LAT_RSYN] = '{serial: info.serial, word: t};
    if (t % (TILE / ROWS_PER_CYCLE) == TILE / ROWS_PER_CYCLE - 1) begin
      exp_tile[now+LAT_DATA_TILE] = '{serial: info.serial, tile_row: t / 8, rel: 1'b0};
      exp_tile[now+LAT_REL_TILE]  = '{serial: info.serial, tile_row: t / 8, rel: 1'b1};
    end
    if (t == FRAME_CYCLES - 1) begin
      exp_done[now+LAT_DONE] = info.serial;
      for (int g = 0; g < GROUPS; g++) begin
        if (exp_csyn.exists(now + LAT_CSYN + g)) fail("column transfers overlap in the schedule");
        exp_csyn[now+LAT_CSYN+g] = '{serial: info.serial, group: g};
      end
    end
  endfunction

  function automatic void flush_after(int now);
    int keys[$];
    keys.delete();
    foreach (exp_start[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_start.delete(keys[i]);
    keys.delete();
    foreach (exp_rsyn[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_rsyn.delete(keys[i]);
    keys.delete();
    foreach (exp_tile[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_tile.delete(keys[i]);
    keys.delete();
    foreach (exp_done[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_done.delete(keys[i]);
    keys.delete();
    foreach (exp_csyn[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_csyn.delete(keys[i]);
    keys.delete();
    foreach (exp_eos[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_eos.delete(keys[i]);
    keys.delete();
    foreach (exp_corr[k]) if (k > now) keys.push_back(k);
    foreach (keys[i]) exp_corr.delete(keys[i]);
    words_sent.delete();
    foreach (blocks[i]) begin
      if (blocks[i].start_cycle >= 0 && blocks[i].groups_seen != GROUPS) blocks[i].aborted = 1'b1;
    end
    held = 1'b0;
    open_block = null;
  endfunction

  function automatic void check_tile_bits(ho_block b, int tile_row, bit rel_plane);
    for (int k = 0; k < BANKS; k++) begin
      int c;
      c = (k - tile_row + BANKS) % BANKS;
      for (int y = 0; y < TILE; y++) begin
        bit [TILE-1:0] want;
        want = rel_plane ? b.rel[TILE*tile_row+y][TILE*c+:TILE] : b.hard[TILE*tile_row+y][TILE*c+:TILE];
        checks++;
        if (tile.bank[k][TILE*y+:TILE] !== want) begin
          fail($sformatf(
               "block %0d tile (%0d,%0d) %s plane row %0d: got %h want %h",
               b.serial,
               tile_row,
               c,
               rel_plane ? "rel" : "data",
               y,
               tile.bank[k][TILE*y+:TILE],
               want
               ));
          return;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (monitor_on) begin
      // ROW SYNDROMES
      if (exp_rsyn.exists(cycle)) begin
        ho_block b;
        int t;
        b = blocks[exp_rsyn[cycle].serial];
        t = exp_rsyn[cycle].word;
        checks++;
        if (rsyn_valid !== '1) begin
          fail($sformatf("block %0d rows %0d: syndromes missing", b.serial, 2 * t));
        end else begin
          if (b.start_cycle < 0 || b.start_cycle >= cycle)
            fail($sformatf("block %0d: row syndrome before block start", b.serial));
          for (int i = 0; i < ROWS_PER_CYCLE; i++) begin
            longint want;
            want = row_syndrome(b, ROWS_PER_CYCLE * t + i);
            checks++;
            if (rsyn[i].row !== ROW_W'(ROWS_PER_CYCLE * t + i) || {31'b0, rsyn[i].syn} !== want)
              fail($sformatf(
                   "block %0d row %0d: got row %0d syn %h, want %h",
                   b.serial,
                   ROWS_PER_CYCLE * t + i,
                   rsyn[i].row,
                   rsyn[i].syn,
                   want
                   ));
          end
          b.rows_seen += ROWS_PER_CYCLE;
          n_rows += ROWS_PER_CYCLE;
        end
        exp_rsyn.delete(cycle);
      end else if (rsyn_valid !== '0) begin
        fail("unexpected row syndrome");
      end

      // TILE WRITES
      if (exp_tile.exists(cycle)) begin
        ho_block  b;
        tile_ev_t ev;
        ev = exp_tile[cycle];
        b  = blocks[ev.serial];
        checks++;
        if (tile_valid !== 1'b1) begin
          fail($sformatf("block %0d tile row %0d: write missing", b.serial, ev.tile_row));
        end else begin
          checks++;
          if (b.start_cycle < 0 || b.start_cycle >= cycle)
            fail($sformatf("block %0d: tile write before block start", b.serial));
          if (tile.tile_row !== TILE_W'(ev.tile_row) || tile.rel !== ev.rel)
            fail($sformatf(
                 "block %0d: tile row %0d plane %0d, want %0d plane %0d",
                 b.serial,
                 tile.tile_row,
                 tile.rel,
                 ev.tile_row,
                 ev.rel
                 ));
          else check_tile_bits(b, ev.tile_row, ev.rel);
          b.tiles_seen++;
          n_tiles++;
        end
        exp_tile.delete(cycle);
      end else if (tile_valid !== 1'b0) begin
        fail("unexpected tile write");
      end

      // BLOCK DONE, after the rows and tiles of this cycle and before a start
      if (exp_done.exists(cycle)) begin
        ho_block b;
        b = blocks[exp_done[cycle]];
        checks++;
        if (blk_done !== '1) fail($sformatf("block %0d: done missing", b.serial));
        checks++;
        if (b.rows_seen != ROWS || b.tiles_seen != 2 * TILES)
          fail($sformatf(
               "block %0d done after %0d rows and %0d tile writes",
               b.serial,
               b.rows_seen,
               b.tiles_seen
               ));
        b.done_cycle = cycle;
        last_done_cycle = cycle;
        n_done++;
        exp_done.delete(cycle);
      end else if (blk_done !== '0) begin
        fail("unexpected block done");
      end

      // BLOCK START
      if (exp_start.exists(cycle)) begin
        ho_block b;
        b = blocks[exp_start[cycle]];
        checks++;
        if (blk_start !== '1) fail($sformatf("block %0d: start missing", b.serial));
        else if (blk_info.sos !== b.sos || blk_info.start_flag !== b.start_flag)
          fail($sformatf(
               "block %0d: info sos %b flag %b, want %b %b (field %h)",
               b.serial,
               blk_info.sos,
               blk_info.start_flag,
               b.sos,
               b.start_flag,
               b.field
               ));
        if (open_block != null && open_block.done_cycle < 0)
          fail($sformatf("block %0d starts before block %0d is done", b.serial, open_block.serial));
        if (b.start_flag) n_flags_set++;
        else n_flags_clear++;
        b.start_cycle = cycle;
        open_block = b;
        n_start++;
        exp_start.delete(cycle);
      end else if (blk_start !== '0) begin
        fail("unexpected block start");
      end

      // COLUMN SYNDROMES
      if (exp_csyn.exists(cycle)) begin
        ho_block  b;
        csyn_ev_t ev;
        ev = exp_csyn[cycle];
        b  = blocks[ev.serial];
        checks++;
        if (csyn_valid !== 1'b1) begin
          fail($sformatf("block %0d column group %0d missing", b.serial, ev.group));
        end else begin
          if (b.done_cycle < 0) fail($sformatf("block %0d: column transfer before done", b.serial));
          if (ev.group > 0 && b.last_group_cycle != cycle - 1)
            fail($sformatf("block %0d: column groups not in consecutive cycles", b.serial));
          checks++;
          if (csyn.group !== 4'(ev.group))
            fail($sformatf("block %0d: column group %0d, want %0d", b.serial, csyn.group, ev.group
                 ));
          for (int k = 0; k < BANKS; k++) begin
            longint want;
            want = col_syndrome(b, BANKS * ev.group + k);
            checks++;
            if ({31'b0, csyn.syn[k]} !== want) begin
              fail($sformatf(
                   "block %0d column %0d: got %h want %h",
                   b.serial,
                   BANKS * ev.group + k,
                   csyn.syn[k],
                   want
                   ));
              break;
            end
          end
          b.groups_seen++;
          b.last_group_cycle = cycle;
          n_groups++;
        end
        exp_csyn.delete(cycle);
      end else if (csyn_valid !== 1'b0) begin
        fail("unexpected column syndromes");
      end

      // END OF STREAM
      if (exp_eos.exists(cycle)) begin
        checks++;
        if (eos_out !== 1'b1) fail("end of stream missing");
        if (exp_eos[cycle] >= 0) begin
          ho_block b;
          b = blocks[exp_eos[cycle]];
          checks++;
          if (b.done_cycle < 0 || b.groups_seen != GROUPS)
            fail($sformatf("end of stream before block %0d was delivered", b.serial));
        end
        n_eos++;
        exp_eos.delete(cycle);
      end else if (eos_out !== 1'b0) begin
        fail("unexpected end of stream");
      end

      // INNER CORRECTIONS
      checks++;
      if (exp_corr.exists(cycle)) begin
        if (ev_inner_corr !== 11'(exp_corr[cycle]))
          fail($sformatf("correction count %0d, want %0d", ev_inner_corr, exp_corr[cycle]));
        n_corr_words++;
        exp_corr.delete(cycle);
      end else if (ev_inner_corr !== '0) begin
        fail($sformatf("correction count %0d with no word", ev_inner_corr));
      end

      // INPUT SIDE: releases, arrivals and stream ends
      if (rst_n === 1'b0) begin
        flush_after(cycle);
      end else begin
        if ((valid || eos) && held) schedule_release(held_info, cycle);
        if (valid) begin
          word_info_t info;
          if (words_sent.size() == 0) begin
            fail("word on the input that the driver did not send");
          end else begin
            info = words_sent.pop_front();
            if (tag.word !== WORD_IDX_W'(info.word))
              fail("driver and monitor disagree on word order");
            exp_corr[cycle+LAT_CORR] = info.corr;
            held = 1'b1;
            held_info = info;
          end
        end else if (eos) begin
          exp_eos[cycle+LAT_EOS] = held ? held_info.serial : -1;
          held = 1'b0;
        end
      end
    end else if (rst_n === 1'b0) begin
      monitor_on = 1'b1;
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // TEST CASES
  // Directed runs at the word, frame and stream edges. Pair (i, i+1) gets an end run and a
  // start run that add up to the burst length plus sum_offset.
  function automatic void boundary_pair(ho_stream s, int i, int sum_offset);
    int r;
    int tail;
    int head;
    r = s.cfg.n_burst;
    tail = $urandom_range(r - 1, 1);
    head = r + sum_offset - tail;
    if (head < 1) head = 1;
    s.sat[i]   = run_at(INNER_N - tail, tail);
    s.sat[i+1] = run_at(0, head);
  endfunction

  function automatic void place_edge_runs(ho_stream s);
    int n;
    int r;
    n = s.frames * CODES_PER_FRAME;
    r = s.cfg.n_burst;
    for (int i = 0; i < n; i++) begin
      s.unsat[i] = $urandom_range(UNSAT_HEAVY - 1, 0);
      s.sat[i]   = '0;
      if ($urandom_range(3, 0) == 0) s.sat[i] = run_at($urandom_range(INNER_N - r, 1), r - 1);
    end
    s.sat[0] = run_at(0, 1);  // short runs at both stream edges
    boundary_pair(s, 4 * 10 + 3, 0);  // across words 10 and 11
    boundary_pair(s, 4 * 20 + 3, -1);  // one short across words 20 and 21
    boundary_pair(s, 4 * 40 + 1, 1);  // inside word 40
    s.sat[4*50+3] = run_at(INNER_N - 20, 20);  // long end run, one bit after it
    s.sat[4*51] = run_at(0, 1);
    s.sat[4*60+2] = run_at(100, r);  // inside a codeword
    s.sat[4*61+2] = run_at(100, r - 1);
    s.unsat[4*70+3] = UNSAT_HEAVY;  // heavy at word edges
    s.unsat[4*80] = INNER_M;
    if (s.frames > 1) boundary_pair(s, CODES_PER_FRAME - 1, 0);  // across frames 0 and 1
    if (s.frames > 2) boundary_pair(s, 2 * CODES_PER_FRAME - 1, -1);
    s.sat[n-1] = run_at(INNER_N - 2, 2);
    for (int i = 0; i < 30; i++)
    boundary_pair(s, $urandom_range(n - 2, 0), $urandom_range(2, 0) - 1);
  endfunction

  task automatic case_full();
    ho_stream s;
    s = new_stream(make_cfg(REL_THRESH_DEF, N_BURST_DEF), 3, 0);
    run_stream(s, 1'b1);
    s = new_stream(make_cfg(40, 6), 2, 0);
    run_stream(s, 1'b1);
  endtask

  // The shortest decoder latency that the queue allows, and random burst lengths.
  task automatic case_gaps();
    ho_stream s;
    dec_lat = 2;
    s = new_stream(make_cfg($urandom_range(100, 20), $urandom_range(15, 1)), 2, 30);
    run_stream(s, 1'b1);
    idle($urandom_range(40, 1));
    s = new_stream(make_cfg($urandom_range(127, 0), $urandom_range(33, 1)), 2, 10);
    run_stream(s, 1'b1);
  endtask

  // A decoder latency near the queue depth.
  task automatic case_burst();
    ho_stream s;
    dec_lat = 33;
    // stream A ends without a run and stream B starts right after with a short one, which its
    // stream edge marks and a join with stream A would not
    s = new_stream(make_cfg(REL_THRESH_DEF, N_BURST_DEF), 3, 5);
    place_edge_runs(s);
    s.sat[3*CODES_PER_FRAME-1] = '0;
    run_stream(s, 1'b1);
    s = new_stream(make_cfg(REL_THRESH_DEF, 12), 2, 0);
    place_edge_runs(s);
    s.sat[0] = run_at(0, 2);
    run_stream(s, 1'b1);
    s = new_stream(make_cfg(REL_THRESH_DEF, 1), 1, 0);
    place_edge_runs(s);
    run_stream(s, 1'b1);
    s = new_stream(make_cfg(REL_THRESH_DEF, RUN_MAX), 1, 10);
    place_edge_runs(s);
    run_stream(s, 1'b1);
    // the extremes of the threshold and burst length
    s = new_stream(make_cfg(0, N_BURST_DEF), 1, 0);
    run_stream(s, 1'b1);
    s = new_stream(make_cfg(1, 0), 1, 0);
    run_stream(s, 1'b1);
    s = new_stream(make_cfg(127, RUN_MAX + 1), 1, 0);
    run_stream(s, 1'b1);
    s = new_stream(make_cfg(127, 33), 1, 20);
    run_stream(s, 1'b1);
  endtask

  task automatic case_start();
    ho_stream s;
    s = new_stream(make_cfg(REL_THRESH_DEF, N_BURST_DEF), 7, 0);
    for (int f = 0; f < 5; f++) s.blocks[f].field = pattern_with(f);
    s.blocks[5].field = zero_with_run(START_W);
    s.blocks[6].field = zero_with_run($urandom_range(START_W - 1, 4));
    run_stream(s, 1'b1);
    s = new_stream(make_cfg(REL_THRESH_DEF, N_BURST_DEF), 1, 0);
    s.blocks[0].field = pattern_with(4);
    run_stream(s, 1'b1);
  endtask

  // Reset in the middle of a frame with words still arriving, then a new stream whose
  // first word arrives in the first cycle after reset.
  task automatic case_reset();
    ho_stream s;
    s = new_stream(make_cfg(REL_THRESH_DEF, N_BURST_DEF), 2, 0);
    mark_bursts(s);
    @(negedge clk);
    cfg = s.cfg;
    idle(1);
    for (int t = 0; t < FRAME_CYCLES; t++) drive_word(s, 0, t);
    for (int t = 0; t < 100; t++) drive_word(s, 1, t);
    drive_word(s, 1, 100);
    rst_n = 1'b0;
    drive_word(s, 1, 101);
    drive_word(s, 1, 102);
    s = new_stream(make_cfg(REL_THRESH_DEF, N_BURST_DEF), 2, 0);
    mark_bursts(s);
    for (int f = 0; f < s.frames; f++) begin
      for (int t = 0; t < FRAME_CYCLES; t++) begin
        drive_word(s, f, t);
        rst_n = 1'b1;
      end
    end
    drive_eos();
    idle(1);
  endtask

  // One stream of a single frame that starts distance cycles after the eos that closes the
  // stream before it. Word 1 follows word 0 after hold idle cycles, and a one-cycle reset
  // comes reset_at cycles after the eos, or never for 0. The driver predicts from the timing
  // table on its own whether the old end is dropped.
  task automatic relock_stream(int distance, int hold, int reset_at);
    ho_stream s;
    int words;
    drive_eos();
    idle(distance - 1);
    s = new_stream(cfg_base, 1, 0);
    mark_bursts(s);
    words = (reset_at > 0) ? dec_lat + reset_at - distance : FRAME_CYCLES;
    if ((reset_at == 0 || distance + hold + 1 < reset_at) &&
        distance + hold + 1 + LAT_START <= LAT_EOS)
      drops_predicted++;
    for (int t = 0; t < words && t < FRAME_CYCLES; t++) begin
      drive_word(s, 0, t);
      if (t == 0) idle(hold);
    end
    if (reset_at > 0) begin
      @(negedge clk);
      rst_n = 1'b0;
      st_valid = 1'b0;
      st_eos = 1'b0;
      llr_valid = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      s = new_stream(cfg_base, 1, 0);
      mark_bursts(s);
      for (int t = 0; t < FRAME_CYCLES; t++) drive_word(s, 0, t);
    end
  endtask

  // Relocks 1 to 20 cycles after eos: at full rate, with word 1 of the new stream at E+17 and
  // at E+18, and with a receive reset near the switch. Every stream is a single frame.
  task automatic case_relock();
    ho_stream s;
    dec_lat = 25;
    drops_predicted = 0;
    s = new_stream(cfg_base, 1, 0);
    mark_bursts(s);
    @(negedge clk);
    cfg = cfg_base;
    idle(1);
    for (int t = 0; t < FRAME_CYCLES; t++) drive_word(s, 0, t);
    for (int distance = 1; distance <= 20; distance++) relock_stream(distance, 0, 0);
    for (int distance = 1; distance <= 16; distance++) relock_stream(distance, 16 - distance, 0);
    for (int distance = 1; distance <= 17; distance++) relock_stream(distance, 17 - distance, 0);
    for (int distance = 1; distance <= 20; distance++)
      relock_stream(distance, $urandom_range(6, 0), 0);
    relock_stream(1, 0, 2);
    relock_stream(1, 0, 10);
    relock_stream(1, 0, 19);
    relock_stream(17, 0, 19);
    relock_stream(17, 0, 20);
    drive_eos();
    idle(dec_lat + 1);
  endtask

  initial begin
    rst_n = 1'b0;
    st_valid = 1'b0;
    st_eos = 1'b0;
    st_tag = '0;
    for (int w = 0; w < CW_PER_CYCLE; w++) st_cw[w] = '0;
    llr_valid = 1'b0;
    llr = '0;
    cfg = RX_CFG_DEF;
    cfg_base = make_cfg(REL_THRESH_DEF, N_BURST_DEF);
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "full";
    idle(4);
    @(negedge clk);
    rst_n = 1'b1;

    case (case_name)
      "full":  case_full();
      "gaps":  case_gaps();
      "burst": case_burst();
      "start": case_start();
      "reset": case_reset();
      "relock": case_relock();
      default: $fatal(1, "unknown case %s", case_name);
    endcase
    idle(LAT_EOS + dec_lat + 8);

    // CLOSING CHECKS
    if (exp_start.size() || exp_rsyn.size() || exp_tile.size() || exp_done.size() ||
        exp_csyn.size() || exp_eos.size() || exp_corr.size())
      fail("outputs still expected at the end");
    foreach (blocks[i]) begin
      ho_block b;
      b = blocks[i];
      if (b.start_cycle >= 0 && (b.done_cycle < 0 || b.groups_seen != GROUPS) && !b.aborted)
        fail($sformatf("block %0d started but not delivered", b.serial));
    end
    $display("case %s: %0d checks, %0d starts, %0d row syndromes, %0d tile writes, %0d done,",
             case_name, checks, n_start, n_rows, n_tiles, n_done);
    $display("  %0d column groups, %0d eos, %0d correction counts, flags set %0d clear %0d,",
             n_groups, n_eos, n_corr_words, n_flags_set, n_flags_clear);
    $display("  codewords in bursts %0d, others %0d, ends dropped %0d", n_burst_cw, n_reliable_cw,
             n_eos_dropped);
    if (drops_predicted >= 0 && n_eos_dropped != drops_predicted)
      fail($sformatf("%0d ends dropped, the driver predicts %0d", n_eos_dropped, drops_predicted));
    if (drops_predicted == 0 || (drops_predicted > 0 && n_eos == 0))
      fail("relock case without both a dropped and a delivered end");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (checks == 0 || n_start == 0 || n_rows == 0 || n_tiles == 0 || n_groups == 0 || n_eos == 0)
      $fatal(1, "nothing checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
