// Top-level testbench: model frames through the channel and injector into the LLR input, payload checked at the AXI4-Stream output.
module bfec_tb;

  import bfec_pkg::*;
  import bfec_tb_pkg::*;
  import bfec_tb_tests_pkg::*;

  localparam realtime CLK_PERIOD = 2.083ns;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned TAIL_FRAMES = 8;  // frames sent after the last checked one
  localparam int unsigned LONG_FRAMES_DEF = 40;

  // DESIGN
  logic clk;
  logic rst_n;
  logic llr_valid;
  llr_word_t llr_word;
  logic rx_tvalid;
  logic rx_tready;
  beat_t rx_tdata;
  keep_t rx_tkeep;
  logic rx_tlast;
  logic rx_tuser;
  logic tx_tready;
  logic line_valid;
  logic [LANES-1:0] line_bits;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  bfec_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_llr_valid(llr_valid),
      .i_llr(llr_word),
      .o_rx_tvalid(rx_tvalid),
      .i_rx_tready(rx_tready),
      .o_rx_tdata(rx_tdata),
      .o_rx_tkeep(rx_tkeep),
      .o_rx_tlast(rx_tlast),
      .o_rx_tuser(rx_tuser),
      .i_tx_tvalid(1'b0),
      .o_tx_tready(tx_tready),
      .i_tx_tdata('0),
      .i_tx_tkeep('0),
      .i_tx_tlast(1'b0),
      .o_line_valid(line_valid),
      .i_line_ready(1'b1),
      .o_line_bits(line_bits),
      .i_psel(1'b0),
      .i_penable(1'b0),
      .i_pwrite(1'b0),
      .i_paddr('0),
      .i_pwdata('0),
      .i_pstrb('0),
      .i_pprot('0),
      .o_pready(pready),
      .o_prdata(prdata),
      .o_pslverr(pslverr),
      .o_irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // RUN STATE
  tb_cfg cfg;
  tb_source source;
  tb_driver driver;
  tb_sink sink;
  tb_scoreboard board;
  longint cycle = 0;
  bit running = 0;
  int unsigned idle_cycles;
  bit watchdog_fired = 0;
  int unsigned own_errors = 0;
  longint unsigned own_checks = 0;
  longint unsigned signature[$];  // payload hash and flag of every output frame of a run

  // PER CYCLE: drive a word, take a beat, watch for progress
  always @(posedge clk) begin
    llr_word_t word;
    int ended;
    bit user;
    bit waited;
    longint unsigned hash;
    cycle++;
    if (running) begin
      if (!driver.done() && driver.valid_next()) begin
        driver.next_word(word, ended);
        board.model.push(word);
        llr_valid <= 1'b1;
        llr_word  <= word;
        if (ended >= 0) source.frames[ended].last_input_cycle = cycle + 1;
      end else begin
        llr_valid <= 1'b0;
        driver.gaps++;
      end

      waited = sink.hold;
      if (sink.sample(rx_tvalid, rx_tready, rx_tdata, rx_tkeep, rx_tlast, rx_tuser, user)) begin
        board.frame_out(sink.beats, user, cycle);
        hash = frame_hash(sink.beats);
        signature.push_back({hash[62:0], user});
        sample_frame(user);
      end
      if (rx_tvalid && rx_tready) sample_beat(waited);
      rx_tready <= sink.ready_next(cycle + 1);

      idle_cycles = (rx_tvalid && rx_tready) ? 0 : idle_cycles + 1;
      if (idle_cycles > cfg.watchdog && !watchdog_fired) begin
        watchdog_fired = 1;
        $error("watchdog: no output beat for %0d cycles (frame %0d next, %0d frames sent)",
               cfg.watchdog, board.next_index, source.next_frame);
      end
    end else begin
      llr_valid <= 1'b0;
      llr_word  <= '0;
      rx_tready <= 1'b0;
    end
  end

  function automatic longint unsigned frame_hash(input beats_t beats);
    longint unsigned hash;
    hash = 64'hcbf2_9ce4_8422_2325;
    foreach (beats[b])
    for (int unsigned w = 0; w < AXIS_W / 64; w++)
    hash = (hash ^ beats[b][64*w+:64]) * 64'h0000_0100_0000_01b3;
    return hash;
  endfunction

  // ONE RUN FROM RESET
  task automatic run_pass(tb_cfg run_cfg);
    cfg = run_cfg;
    source = new(cfg, cfg.frames + TAIL_FRAMES);
    driver = new(cfg, source);
    sink = new(cfg);
    board = new(cfg, source);
    signature = {};
    sample_run();
    foreach (cfg.imps[i]) sample_impairment(cfg.imps[i]);

    running = 0;
    rst_n   = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    idle_cycles = 0;
    running = 1;
    $display(
        "[%0d] %s: seed %0d, stream starts at LLR %0d of frame 0 (lane %0d), lock on frame %0d",
        cycle, cfg.name, cfg.seed, cfg.start_pos, cfg.start_pos % LANES, source.lock_frame);

    while (!board.finished() && !watchdog_fired) @(posedge clk);
    running = 0;
    board.close();
    report();
  endtask

  task automatic report();
    string kinds;
    $display("%s: %0d frames built, %0d words driven, %0d gap cycles", cfg.name, source.next_frame,
             driver.words, driver.gaps);
    $display("%s: %0d frames out, %0d flagged, %0d dropped (first dropped frame %0d)", cfg.name,
             board.out_frames, board.flagged, board.drops, board.first_drop);
    $display("%s: %0d beats accepted, %0d cycles with tvalid high and tready low", cfg.name,
             sink.accepted, sink.stalled);
    $display("%s: %0d frames compared with the receive model", cfg.name, board.model.compared);
    if (board.latency_count > 0)
      $display(
          "%s: latency last input word to last beat: min %0d, mean %0d, max %0d cycles (%0d frames)",
          cfg.name,
          board.latency_min,
          board.latency_sum / longint'(board.latency_count),
          board.latency_max,
          board.latency_count
      );
    kinds = "";
    for (int k = 0; k < IMP_KINDS; k++) begin
      imp_e kind;
      kind = imp_e'(k);
      if (source.injected[k] > 0)
        kinds = {kinds, $sformatf(" %s:%0d", kind.name(), source.injected[k])};
    end
    if (kinds != "") $display("%s: frames impaired%s", cfg.name, kinds);
  endtask

  // REGISTER CHECKS
  // The frame, drop, flip and lock counters are read over APB once the register map is
  // specified. Until then the check cannot run, and a test that needs it fails.
  task automatic check_counters();
    own_checks++;
    own_errors++;
    $error("counters: the register map is not specified, so the counters cannot be read");
  endtask

  // TEST
  initial begin
    string name;
    int unsigned long_frames;
    int unsigned frames;
    int unsigned watchdog;
    tb_cfg first;
    tb_cfg second;
    longint unsigned first_signature[$];
    int unsigned errors;
    longint unsigned checks;

    if (!$value$plusargs("test=%s", name)) name = "noise-free";
    if (!$value$plusargs("long_frames=%d", long_frames)) long_frames = LONG_FRAMES_DEF;
    first = test_config(name, long_frames);
    if (first == null) $fatal(1, "unknown test %s", name);
    if ($value$plusargs("frames=%d", frames)) first.frames = frames;
    if ($value$plusargs("watchdog=%d", watchdog)) first.watchdog = watchdog;

    run_pass(first);
    errors = source.errors + sink.errors + board.errors;
    checks = longint'(source.checks) + sink.checks + board.checks;

    // same frames again from reset, with other valid gaps
    if (name == "gap-invariance") begin
      first_signature = signature;
      second = test_config(name, long_frames);
      second.frames = first.frames;
      second.gap = GAP_BURSTY;
      run_pass(second);
      errors += source.errors + sink.errors + board.errors;
      checks += longint'(source.checks) + sink.checks + board.checks;
      own_checks++;
      if (signature.size() == 0 || signature != first_signature) begin
        own_errors++;
        $error("gap-invariance: %0d frames out without gaps, %0d with, outputs differ",
               first_signature.size(), signature.size());
        for (int i = 0; i < signature.size() && i < first_signature.size(); i++)
        if (signature[i] != first_signature[i]) begin
          $display("  output frame %0d first differs: %h against %h", i, signature[i],
                   first_signature[i]);
          break;
        end
      end
    end

    if (name == "counters") check_counters();

    errors += own_errors;
    checks += own_checks;
    if (watchdog_fired) errors++;
    if (checks == 0) $fatal(1, "%s: nothing was checked", name);
    if (errors > 0) $fatal(1, "%s: %0d errors in %0d checks", name, errors, checks);
    $display("TEST PASSED %s: %0d checks", name, checks);
    $finish;
  end

  // ASSERTIONS
  a_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !running)
    rx_tvalid && !rx_tready |=> rx_tvalid && $stable(
      rx_tdata
  ) && $stable(
      rx_tkeep
  ) && $stable(
      rx_tlast
  ))
  else $error("tvalid or the beat changed before tready");
  a_rx_known :
  assert property (@(posedge clk) disable iff (!rst_n || !running) !$isunknown(
      rx_tvalid
  ) && (!rx_tvalid || !$isunknown(
      {rx_tlast, rx_tkeep}
  )))
  else $error("unknown tvalid, tlast or tkeep");
  a_rx_user_known :
  assert property (@(posedge clk) disable iff (!rst_n || !running)
    rx_tvalid && rx_tlast |-> !$isunknown(
      rx_tuser
  ))
  else $error("unknown tuser on a tlast beat");

  // COVERAGE
  int unsigned cov_gap;
  int unsigned cov_ready;
  int unsigned cov_lane;
  int unsigned cov_kind;
  int unsigned cov_place;
  int unsigned cov_boundary;
  bit cov_user;
  bit cov_waited;
  bit cov_last;
  bit cov_after_drop;
  int unsigned drops_seen = 0;

  covergroup cg_run;
    coverpoint cov_gap {
      bins none = {GAP_NONE};
      bins random = {GAP_RANDOM};
      bins duty = {GAP_DUTY};
      bins bursty = {GAP_BURSTY};
    }
    coverpoint cov_ready {
      bins ready_high = {READY_ALWAYS};
      bins random = {READY_RANDOM};
      bins one_in_eight = {READY_ONE_IN_EIGHT};
    }
    coverpoint cov_lane {
      bins lane0 = {0};
      bins head = {[1 : 127]};
      bins middle = {[128 : 1024]};
      bins split_word = {[1025 : 1151]};
    }
  endgroup

  covergroup cg_impairment;
    coverpoint cov_kind {bins kind[] = {[0 : IMP_KINDS - 1]};}
    coverpoint cov_place {
      bins in_codeword = {0};
      bins codewords = {1};
      bins words = {2};
      bins frames = {3};
      bins align_word = {4};
    }
    coverpoint cov_boundary {bins none = {0}; bins circulant[] = {[1 : 8]};}
    kind_place: cross cov_kind, cov_place;
  endgroup

  covergroup cg_beat;
    coverpoint cov_waited;
    coverpoint cov_last;
    waited_last: cross cov_waited, cov_last;
  endgroup

  covergroup cg_frame;
    coverpoint cov_user;
    coverpoint cov_after_drop;
  endgroup

  cg_run cov_run = new;
  cg_impairment cov_impairment = new;
  cg_beat cov_beat = new;
  cg_frame cov_frame = new;

  function automatic void sample_run();
    cov_gap   = cfg.gap;
    cov_ready = cfg.ready;
    cov_lane  = (LINE_BITS - cfg.start_pos) % LANES;
    cov_run.sample();
  endfunction

  function automatic void sample_impairment(tb_impairment imp);
    int unsigned first_pos;
    int unsigned last_pos;
    int unsigned end_in_codeword;
    first_pos = 32'(imp.first % FRAME_LLRS);
    last_pos = 32'(imp.last() % FRAME_LLRS);
    end_in_codeword = (last_pos + 1) % INNER_N;
    cov_kind = imp.kind;
    if (first_pos < AW_W) cov_place = 4;
    else if (imp.first_frame() != imp.last_frame()) cov_place = 3;
    else if (first_pos / LANES != last_pos / LANES) cov_place = 2;
    else if (first_pos / INNER_N != last_pos / INNER_N) cov_place = 1;
    else cov_place = 0;
    cov_boundary = 0;
    if (imp.kind inside {IMP_WRONG_SIGN, IMP_SLIP} && end_in_codeword % 32 == 0)
      cov_boundary = end_in_codeword / 32;
    cov_impairment.sample();
  endfunction

  function automatic void sample_beat(bit waited);
    cov_waited = waited;
    cov_last   = rx_tlast;
    cov_beat.sample();
  endfunction

  function automatic void sample_frame(bit user);
    cov_user = user;
    cov_after_drop = (board.drops != drops_seen);
    drops_seen = board.drops;
    cov_frame.sample();
  endfunction

endmodule
