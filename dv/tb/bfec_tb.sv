// Top-level testbench: model frames through the channel and injector into the LLR input, payload checked at the AXI4-Stream output.
module bfec_tb;

  import bfec_pkg::*;
  import bfec_tb_pkg::*;
  import bfec_tb_tests_pkg::*;

  localparam realtime CLK_PERIOD = 2.083ns;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned LONG_FRAMES_DEF = 40;
  localparam int unsigned APB_WAIT_LIMIT = 16;  // the register file has no wait states
  localparam int unsigned IRQ_LATENCY_MAX = 64;  // testbench bound, word to o_irq
  localparam int unsigned STALL_CYCLES = 700;  // client stall that forces output-buffer drops
  localparam int unsigned OFF_STALL_CYCLES = 16;  // tready low around a receive disable

  // DESIGN
  logic clk;
  logic rst_n = 1'b0;
  logic llr_valid;
  llr_word_t llr_word;
  logic rx_tvalid;
  logic rx_tready;
  beat_t rx_tdata;
  keep_t rx_tkeep;
  logic rx_tlast;
  logic rx_tuser;
  logic tx_tvalid;
  logic tx_tready;
  beat_t tx_tdata;
  keep_t tx_tkeep;
  logic tx_tlast;
  logic line_valid;
  logic line_ready;
  logic [LANES-1:0] line_bits;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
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
      .i_tx_tvalid(tx_tvalid),
      .o_tx_tready(tx_tready),
      .i_tx_tdata(tx_tdata),
      .i_tx_tkeep(tx_tkeep),
      .i_tx_tlast(tx_tlast),
      .o_line_valid(line_valid),
      .i_line_ready(line_ready),
      .o_line_bits(line_bits),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_pready(pready),
      .o_prdata(prdata),
      .o_pslverr(pslverr),
      .o_irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // POWER-UP
  // The registered path resets start at random values, so a unit can run its first cycle on
  // random state before its reset copy takes i_rst_n. The design's assertions start after that.
  initial begin
    $assertoff(0, u_dut);
    repeat (2) @(posedge clk);
    $asserton(0, u_dut);
  end

  // RUN STATE
  // Cycle n is the one that ends with the n-th rising edge. The per-cycle block samples the
  // outputs of cycle n at that edge and drives the inputs of cycle n+1. At a falling edge,
  // cycle still holds the number of the previous cycle.
  tb_cfg cfg;
  tb_source source;
  tb_driver driver;
  tb_sink sink;
  tb_scoreboard board;
  tb_tx tx;
  longint cycle = 0;
  bit running = 0;
  int unsigned idle_cycles;
  bit watchdog_fired = 0;
  int unsigned reset_left = 0;  // reset cycles still to drive
  longint reset_release_cycle = -1;  // first cycle after the last reset
  int unsigned reset_gap_left = 0;  // idle cycles still due after a receive reset
  bit feed_model = 1;  // the words driven reach the design's receive path
  bit discard_done;
  bit tx_idle_error = 0;
  bit armed = 0;  // reset has reached every flop, whatever the random initial state
  longint irq_rise = -1;  // first cycle with o_irq high since irq_rise was cleared
  int unsigned total_errors = 0;
  longint unsigned total_checks = 0;
  int unsigned own_errors = 0;
  longint unsigned own_checks = 0;
  longint unsigned signature[$];  // payload hash and flag of every output frame of a run
  longint last_decoy_cycle = -1;
  longint rx_on_cycle = -1;  // first cycle with RX_EN set again
  bit track_corrections = 0;  // the model's corrections are noted frame by frame
  bit known_check = 0;  // control outputs must be known in every cycle out of reset
  bit unknown_at_start = 0;  // and were unknown before the first clock edge
  longint unsigned known_cycles = 0;
  int unsigned unknown_cycles = 0;

  // PER CYCLE: reset, drive a word, take a beat, watch for progress
  always @(posedge clk) begin
    llr_word_t word;
    int ended;
    int aligned;
    bit in_reset;
    bit user;
    bit waited;
    longint unsigned hash;
    cycle++;
    if (cycle >= 2) armed <= 1'b1;

    in_reset = reset_left > 0;
    if (in_reset) reset_left--;
    if (!in_reset && !rst_n) begin
      reset_release_cycle = cycle + 1;
      reset_gap_left = (cfg != null) ? cfg.reset_gap : 0;
    end
    rst_n <= !in_reset;

    // transmit path, and in loopback the line words it sends
    if (running && cfg.loopback) begin
      tx.step(cycle, rst_n !== 1'b1, tx_tready, line_valid, line_bits);
      tx_tvalid  <= tx.tvalid && !in_reset;
      tx_tdata   <= tx.tdata;
      tx_tkeep   <= tx.tkeep;
      tx_tlast   <= tx.tlast;
      line_ready <= tx.line_ready;
    end else begin
      tx_tvalid  <= 1'b0;
      tx_tdata   <= '0;
      tx_tkeep   <= '0;
      tx_tlast   <= 1'b0;
      line_ready <= 1'b1;
      if (armed && !tx_idle_error && (tx_tready !== 1'b0 || line_valid !== 1'b0)) begin
        tx_idle_error = 1;
        own_errors++;
        $error("o_tx_tready %b, o_line_valid %b with TX_EN clear", tx_tready, line_valid);
      end
    end

    if (running && !in_reset) begin
      if (reset_gap_left > 0) begin
        reset_gap_left--;
        llr_valid <= 1'b0;
        llr_word  <= decoy_word();
        driver.gaps++;
      end else if (!driver.waiting() && !driver.paused() && driver.valid_next()) begin
        driver.next_word(word, ended, aligned);
        if (feed_model) board.model.push(word);
        if (feed_model && track_corrections) board.model.note_corrections();
        llr_valid <= 1'b1;
        llr_word  <= word;
        if (ended >= 0) source.frames[ended].last_input_cycle = cycle + 1;
        if (aligned >= 0) source.frames[aligned].aw_cycle = cycle + 1;
      end else if (cfg.decoys && driver.paused()) begin
        llr_valid <= 1'b1;
        llr_word  <= decoy_word();
        last_decoy_cycle = cycle + 1;
      end else begin
        llr_valid <= 1'b0;
        if (cfg.gap_garbage) llr_word <= driver.garbage_word();
        driver.gaps++;
      end
      rx_tready <= sink.ready_next(cycle + 1);
    end else begin
      llr_valid <= running && cfg.decoys;
      llr_word  <= decoy_word();
      if (running && cfg.decoys) last_decoy_cycle = cycle + 1;
      rx_tready <= 1'b0;
    end

    if (irq === 1'b1 && irq_rise < 0) irq_rise = cycle;

    // outputs of the cycle that just ended
    if (running && rst_n) begin
      waited = sink.hold;
      if (sink.sample(
              cycle, rx_tvalid, rx_tready, rx_tdata, rx_tkeep, rx_tlast, rx_tuser, user
          )) begin
        board.frame_out(sink.beats, user, cycle);
        hash = frame_hash(sink.beats);
        signature.push_back({hash[62:0], user});
        sample_frame(user);
      end
      if (rx_tvalid && rx_tready) sample_beat(waited);
      if (sink.rx_off && !discard_done && cycle >= sink.off_cycle && !sink.off_pending) begin
        board.discard_pending(cfg.rx_on_frame);
        discard_done = 1;
      end

      idle_cycles = (rx_tvalid && rx_tready) ? 0 : idle_cycles + 1;
      if (idle_cycles > cfg.watchdog && !watchdog_fired) begin
        watchdog_fired = 1;
        $error("watchdog: no output beat for %0d cycles (frame %0d next, %0d frames sent)",
               cfg.watchdog, board.next_index, source.next_frame);
      end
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

  // APB MASTER
  // Transfers run back to back in the order queued. The master drives and samples on the
  // falling edge, so a transfer lands in a known cycle relative to the stimulus, and a
  // request starts at the first falling edge after it was queued.
  tb_apb_req apb_queue[$];
  event apb_done;

  function automatic bit apb_may_start(tb_apb_req req);
    if (req.queued >= $realtime) return 0;
    if (req.start == APB_IN_LAST_RESET_CYCLE) return rst_n === 1'b0 && reset_left == 0;
    return rst_n === 1'b1;
  endfunction

  initial begin
    tb_apb_req req;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    forever begin
      @(negedge clk);
      if (apb_queue.size() == 0 || !apb_may_start(apb_queue[0])) begin
        psel = 1'b0;
        penable = 1'b0;
        continue;
      end

      // setup phase
      req = apb_queue.pop_front();
      psel = 1'b1;
      penable = 1'b0;
      pwrite = req.write;
      paddr = req.addr;
      pwdata = req.write ? req.wdata : '0;
      pstrb = req.write ? req.strb : '0;
      pprot = req.prot;
      req.setup_cycle = cycle + 1;
      req.irq_at_setup = irq;

      // access phase, held until PREADY
      @(negedge clk);
      penable = 1'b1;
      while (pready !== 1'b1) begin
        if (rst_n === 1'b1) req.waits++;
        if (req.waits > APB_WAIT_LIMIT) begin
          req.timeout = 1;
          break;
        end
        @(negedge clk);
      end
      req.access_cycle = cycle + 1;
      req.rdata = prdata;
      req.error = pslverr;
      req.done = 1;
      sample_apb(req);
      apb_act(req);
      ->apb_done;
    end
  end

  // Stimulus that follows a CTRL write from the first cycle the new value applies.
  function automatic void apb_act(tb_apb_req req);
    if (req.timeout) return;
    case (req.action)
      APB_RX_OFF: begin
        feed_model = 0;
        sink.receive_off(req.access_cycle + 1);
      end
      APB_RX_ON: begin
        rx_on_cycle = req.access_cycle + 1;
        reset_gap_left = cfg.reset_gap;
        sink.receive_on();
        board.restart_model();
        feed_model = 1;
        driver.pause_at = -1;
      end
      APB_TX_OFF: tx.disable_path(req.access_cycle + 1);
      APB_TX_ON: tx.enable(req.access_cycle + 1);
      default: ;
    endcase
  endfunction

  function automatic tb_apb_req apb_req(bit write, logic [11:0] addr, logic [31:0] data,
                                        logic [3:0] strb);
    tb_apb_req req;
    req = new(write, addr, data, strb);
    return req;
  endfunction

  task automatic apb_post(tb_apb_req req);
    req.queued = $realtime;
    apb_queue.push_back(req);
  endtask

  task automatic apb_wait(tb_apb_req req);
    while (!req.done) @(apb_done);
  endtask

  function automatic void check(bit ok, string text);
    own_checks++;
    if (!ok) begin
      own_errors++;
      $error("%s", text);
    end
  endfunction

  function automatic void check_response(tb_apb_req req, bit error_expected);
    string access;
    access = $sformatf("%s %s", req.write ? "write" : "read", reg_name(req.addr));
    check(!req.timeout, $sformatf("%s: no PREADY after %0d wait states", access, req.waits));
    check(req.error === error_expected, $sformatf("%s: PSLVERR %b", access, req.error));
    if (!req.write && !req.timeout)
      check(!$isunknown(req.rdata), $sformatf("%s: unknown bits in %h", access, req.rdata));
  endfunction

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    tb_apb_req req;
    req = new(0, addr, '0, '0);
    apb_post(req);
    apb_wait(req);
    check_response(req, 0);
    data = req.rdata;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                           apb_action_e action = APB_NO_ACTION);
    tb_apb_req req;
    req = new(1, addr, data, strb);
    req.action = action;
    apb_post(req);
    apb_wait(req);
    check_response(req, 0);
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] expected, string when);
    logic [31:0] data;
    reg_read(addr, data);
    check(data === expected, $sformatf(
          "%s: %s reads %h, expected %h", when, reg_name(addr), data, expected));
  endtask

  // An access that must fail: PSLVERR, zero read data, nothing changed.
  task automatic reg_refused(bit write, logic [11:0] addr, logic [31:0] data);
    tb_apb_req req;
    req = new(write, addr, data, 4'hf);
    apb_post(req);
    apb_wait(req);
    check_response(req, 1);
    if (!write)
      check(req.rdata === '0, $sformatf("refused read of %s returns %h", reg_name(addr), req.rdata
            ));
  endtask

  task automatic read_counters(output logic [31:0] counts[CNT_COUNT]);
    for (int unsigned i = 0; i < CNT_COUNT; i++)
      reg_read(REG_CNT_INNER_CORR + 12'(4 * i), counts[i]);
  endtask

  function automatic void expect_counter(logic [31:0] counts[CNT_COUNT], logic [11:0] addr,
                                         longint expected, string source_name);
    logic [31:0] value;
    value = counts[(addr-REG_CNT_INNER_CORR)/4];
    check(longint'(value) == expected, $sformatf(
          "%s reads %0d, %s gives %0d", reg_name(addr), value, source_name, expected));
  endfunction

  // RUN CONTROL
  task automatic new_pass(tb_cfg run_cfg);
    cfg = run_cfg;
    source = new(cfg, cfg.frames + cfg.tail_frames);
    driver = new(cfg, source);
    sink = new(cfg);
    board = new(cfg, source);
    tx = new(cfg, source);
    signature = {};
    feed_model = 1;
    discard_done = 0;
    sample_run();
    foreach (cfg.imps[i]) sample_impairment(cfg.imps[i]);
  endtask

  // Holds reset for a number of cycles from the next rising edge and returns in the first
  // cycle after it. The stimulus drives its first word in that cycle.
  task automatic reset_design(int unsigned cycles);
    reset_left  = cycles;
    idle_cycles = 0;
    do @(negedge clk); while (reset_left > 0 || rst_n !== 1'b1);
  endtask

  task automatic announce();
    $display(
        "[%0d] %s: seed %0d, stream starts at LLR %0d of frame 0 (lane %0d), lock on frame %0d",
        cycle, cfg.name, cfg.seed, cfg.start_pos, cfg.start_pos % LANES, source.lock_frame);
  endtask

  // Debug: +rel_thresh=N sets the reliability threshold of the design, from the first cycle
  // after reset, and of the model.
  task automatic start_pass(tb_cfg run_cfg);
    int unsigned rel_thresh;
    tb_apb_req   req;
    new_pass(run_cfg);
    running = 1;
    if ($value$plusargs("rel_thresh=%d", rel_thresh)) begin
      req = apb_req(1, REG_REL_CFG, (N_BURST_DEF << 8) | rel_thresh, 4'hf);
      apb_post(req);
      bfec_rx_config(FR_THRESH_DEF, N_LOCK_DEF, N_LOSS_DEF, rel_thresh, N_BURST_DEF);
    end
    reset_design(RESET_CYCLES);
    announce();
    if (req != null) begin
      apb_wait(req);
      check_response(req, 0);
    end
  endtask

  // Runs until the test's frames are accounted for, then, when the test asks for it, until
  // the input has ended and the output has been idle for a while.
  task automatic run_to_end();
    while (!board.finished() && !watchdog_fired) @(negedge clk);
    if (cfg.quiet > 0)
      while (!watchdog_fired && !(driver.done() && idle_cycles >= cfg.quiet)) @(negedge clk);
  endtask

  task automatic close_pass();
    board.close();
    report();
    total_errors += source.errors + sink.errors + board.errors + tx.errors;
    total_checks += longint'(source.checks) + sink.checks + board.checks + tx.checks;
  endtask

  task automatic end_pass();
    running = 0;
    close_pass();
  endtask

  task automatic run_pass(tb_cfg run_cfg);
    start_pass(run_cfg);
    run_to_end();
    end_pass();
  endtask

  task automatic report();
    string kinds;
    $display("%s: %0d frames built, %0d words driven, %0d gap cycles", cfg.name, source.next_frame,
             driver.words, driver.gaps);
    $display("%s: %0d frames out, %0d flagged, %0d dropped (first dropped frame %0d)", cfg.name,
             board.out_frames, board.flagged, board.drops, board.first_drop);
    $display("%s: %0d beats accepted, %0d cycles with tvalid high and tready low", cfg.name,
             sink.accepted, sink.stalled);
    $display("%s: %0d frames compared with the receive model", cfg.name, board.model_compared);
    if (board.discarded > 0 || sink.closed > 0)
      $display(
          "%s: %0d frames lost in a receive-path reset, %0d packets closed early",
          cfg.name,
          board.discarded,
          sink.closed
      );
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
    if (cfg.loopback)
      $display(
          "%s: transmit path took %0d beats, sent %0d line words (%0d waited for ready), %0d line frames checked against the model",
          cfg.name,
          tx.beats_sent,
          tx.line_words,
          tx.line_stalls,
          tx.captured
      );
  endtask

  task automatic wait_frames_out(int unsigned count);
    while (board.out_frames < count && !watchdog_fired) @(negedge clk);
  endtask

  // Waits for a cycle in the middle of an output packet, far from any counted tlast beat.
  task automatic wait_mid_packet();
    while (!watchdog_fired && !(sink.beat_count >= 60 && sink.beat_count <= 180)) @(negedge clk);
  endtask

  // TESTS

  // The same frames again from reset, with other valid gaps, give the same output.
  task automatic test_gap_invariance(tb_cfg first, int unsigned long_frames);
    tb_cfg second;
    longint unsigned first_signature[$];
    run_pass(first);
    first_signature = signature;
    second = test_config(first.name, long_frames);
    second.frames = first.frames;
    second.gap = GAP_BURSTY;
    run_pass(second);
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
  endtask

  // Counters read once the output is idle. A noise-free run with a slip over two whole frames
  // and a client stall must count no correction, every frame and drop seen at the AXI port,
  // one lock and two slips. Two AWGN runs, without and with gaps, must agree with the model
  // and with each other.
  task automatic test_counters(tb_cfg first);
    tb_apb_req ber;
    logic [31:0] counts[CNT_COUNT];
    logic [31:0] no_gap_counts[CNT_COUNT];
    longint unsigned windows;
    longint unsigned frames_in;
    logic [31:0] ber_status;
    logic [31:0] irq_status;
    logic [31:0] rx_state;

    // NOISE-FREE RUN
    new_pass(first);
    running = 1;
    ber = new(1, REG_BER_CFG, 32'd2, 4'hf);
    apb_post(ber);
    reset_design(RESET_CYCLES);
    announce();
    apb_wait(ber);
    check_response(ber, 0);
    wait_frames_out(2);
    sink.stall_first = cycle + 2;
    sink.stall_last  = cycle + 1 + STALL_CYCLES;
    run_to_end();

    read_counters(counts);
    expect_counter(counts, REG_CNT_INNER_CORR, 0, "noise-free input");
    expect_counter(counts, REG_CNT_SC_FLIPS, 0, "noise-free input");
    expect_counter(counts, REG_CNT_OUTER_CORR, 0, "noise-free input");
    expect_counter(counts, REG_CNT_VETO, 0, "noise-free input");
    expect_counter(counts, REG_CNT_REFUSED, 0, "noise-free input");
    expect_counter(counts, REG_CNT_STALE, 0, "noise-free input");
    expect_counter(counts, REG_CNT_UNREPLAYED, 0, "noise-free input");
    expect_counter(counts, REG_CNT_CHK_FAIL, 0, "noise-free input");
    expect_counter(counts, REG_CNT_FRAME_UNCORR, sink.user_beats, "the AXI port");
    expect_counter(counts, REG_CNT_FRAME_OUT, sink.last_beats, "the AXI port");
    expect_counter(counts, REG_CNT_FRAME_DROP, board.drops, "the AXI port");
    expect_counter(counts, REG_CNT_LOCK, source.lock_frames.size(), "the stimulus");
    expect_counter(counts, REG_CNT_LOSS, source.loss_frames.size(), "the stimulus");
    expect_counter(counts, REG_CNT_SLIP, source.slips(), "the stimulus");
    expect_counter(counts, REG_CNT_MFC_JUMP, 0, "a continuous stream");
    expect_counter(counts, REG_CNT_TX_LEN_ERR, 0, "an idle transmitter");
    check(board.drops > 0, "counters: the client stall caused no drop");
    check(source.slips() == 2, "counters: the stimulus does not hold a slip and a slip-back");

    rx_state = source.aw_inverted(source.next_frame - 1) ? RX_STATE_LOCKED | RX_STATE_INVERTED :
        RX_STATE_LOCKED;
    reg_expect(REG_RX_STATE, rx_state, "idle output");
    reg_expect(REG_RX_HEADER, (cfg.status << 16) | 32'(board.last_mfc), "idle output");

    // BER windows of four frames counted at the handoff, all without a correction. The model's
    // handoff, like the design's, holds the last frame in for its next neighbour.
    frames_in = bfec_rx_counter(MODEL_FRAMES_IN);
    windows = frames_in > 0 ? (frames_in - 1) / 4 : 0;
    ber_status = windows > 0 ? 32'((windows % 256) << 16) | BER_STATUS_VALID | 32'd2 : '0;
    reg_expect(REG_BER_STATUS, ber_status, "idle output");
    reg_expect(REG_BER_COUNT, 0, "idle output");

    irq_status = IRQ_LOCK;
    if (source.slips() > 0) irq_status |= IRQ_SLIP;
    if (board.drops > 0) irq_status |= IRQ_DROP;
    if (sink.user_beats > 0) irq_status |= IRQ_UNCORR;
    if (windows > 0) irq_status |= IRQ_BER_DONE;
    reg_expect(REG_IRQ_STATUS, irq_status, "idle output");
    check(irq === 1'b0, "counters: o_irq high with every interrupt disabled");
    end_pass();

    // AWGN RUNS WITHOUT AND WITH GAPS
    for (int run = 0; run < 2; run++) begin
      start_pass(counters_awgn_config(first, run == 1));
      if ($test$plusargs("trace_window")) trace_window();
      run_to_end();
      model_counters(counts);
      check(counts[0] > 0, "counters: the AWGN run made no inner correction");
      $display("%s: counters %p", cfg.name, counts);
      if (run == 0) no_gap_counts = counts;
      else
        for (int unsigned i = 0; i < CNT_COUNT; i++)
        check(counts[i] === no_gap_counts[i], $sformatf(
              "%s reads %0d with gaps and %0d without",
              reg_name(
                  REG_CNT_INNER_CORR + 12'(4 * i)
              ),
              counts[i],
              no_gap_counts[i]
              ));
      end_pass();
    end
  endtask

  // Receive counters once the output is idle, each equal to the model's receiver or to what
  // the AXI port carried.
  task automatic model_counters(output logic [31:0] counts[CNT_COUNT]);
    read_counters(counts);
    expect_counter(counts, REG_CNT_INNER_CORR, bfec_rx_counter(MODEL_INNER_CORR), "the model");
    expect_counter(counts, REG_CNT_SC_FLIPS, bfec_rx_counter(MODEL_SC_FLIPS), "the model");
    expect_counter(counts, REG_CNT_OUTER_CORR, bfec_rx_counter(MODEL_OUTER_CORR), "the model");
    expect_counter(counts, REG_CNT_VETO, bfec_rx_counter(MODEL_VETOES), "the model");
    expect_counter(counts, REG_CNT_REFUSED, bfec_rx_counter(MODEL_REFUSED), "the model");
    expect_counter(counts, REG_CNT_STALE, bfec_rx_counter(MODEL_STALE), "the model");
    expect_counter(counts, REG_CNT_UNREPLAYED, bfec_rx_counter(MODEL_UNREPLAYED), "the model");
    expect_counter(counts, REG_CNT_CHK_FAIL, bfec_rx_counter(MODEL_CONSISTENCY_FAIL),
                   "the model");
    expect_counter(counts, REG_CNT_FRAME_UNCORR, sink.user_beats, "the AXI port");
    expect_counter(counts, REG_CNT_FRAME_OUT, sink.last_beats, "the AXI port");
    expect_counter(counts, REG_CNT_FRAME_DROP, board.drops, "the AXI port");
    expect_counter(counts, REG_CNT_LOCK, bfec_rx_counter(MODEL_LOCKS), "the model");
    expect_counter(counts, REG_CNT_LOSS, bfec_rx_counter(MODEL_LOSSES), "the model");
    expect_counter(counts, REG_CNT_SLIP, bfec_rx_counter(MODEL_SLIPS), "the model");
  endtask

  // Idle cycles that carry garbage. Besides the frames, every correction and framer counter
  // must equal the model's, because the codes would hide a few garbage LLRs taken as data.
  task automatic test_garbage_gaps(tb_cfg first);
    logic [31:0] counts[CNT_COUNT];
    start_pass(first);
    run_to_end();
    model_counters(counts);
    check(counts[0] > 0, $sformatf("%s: the run made no inner correction", cfg.name));
    check(driver.gaps > 0, $sformatf("%s: no idle cycle was driven", cfg.name));
    $display("%s: counters %p", cfg.name, counts);
    end_pass();
  endtask

  // AWGN on some frames only. Every receive counter must equal the model's, and the frames out
  // and flagged must equal the model's frames paired with them and those of them it flags.
  task automatic test_noisy_frames(tb_cfg first);
    logic [31:0] counts[CNT_COUNT];
    start_pass(first);
    board.model.show = 1;
    $display("%s: AWGN at pre-FEC BER %g on frames %0d to %0d, the others noise-free", cfg.name,
             cfg.pre_ber, cfg.awgn_first, cfg.awgn_last);
    run_to_end();
    model_counters(counts);
    $display("%s: counters %p, %0d outer codewords with a register length above four", cfg.name,
             counts, bfec_rx_counter(MODEL_OUTER_LONG));
    end_pass();

    // the model pairs its last frames when the pass closes
    expect_counter(counts, REG_CNT_FRAME_UNCORR, board.model.flagged, "the model's frames");
    expect_counter(counts, REG_CNT_FRAME_OUT, board.model.compared, "the model's frames");
    check(board.model.compared >= cfg.frames - source.lock_frame, $sformatf(
          "%s: %0d frames compared with the model", cfg.name, board.model.compared));
    check(board.model.flagged > 0, $sformatf(
          "%s: the model flags no frame, so the noise stayed within the codes' reach", cfg.name));
    check(bfec_rx_counter(MODEL_OUTER_LONG) > 0, $sformatf(
          "%s: no outer codeword took the solver's register length above four", cfg.name));
    check(counts[0] > 0, $sformatf("%s: the run made no inner correction", cfg.name));
  endtask

  // Noise-free runs with recoverable impairments. Every counter must equal the model's, each
  // impairment must have reached the input, and the run must have made some correction.
  task automatic test_impairment_counters(tb_cfg first);
    logic [31:0] counts[CNT_COUNT];
    int unsigned corrections;
    start_pass(first);
    run_to_end();
    model_counters(counts);
    expect_counter(counts, REG_CNT_MFC_JUMP, 0, "a continuous stream");
    expect_counter(counts, REG_CNT_TX_LEN_ERR, 0, "an idle transmitter");
    corrections = counts[0] + counts[1];  // CNT_INNER_CORR, CNT_SC_FLIPS
    check(corrections > 0, $sformatf("%s: no inner correction and no staircase flip", cfg.name));
    foreach (cfg.imps[i])
      check(source.injected[cfg.imps[i].kind] > 0, $sformatf(
            "%s: %s was never injected", cfg.name, cfg.imps[i].label));
    reg_expect(REG_RX_STATE, RX_STATE_LOCKED, "idle output");
    reg_expect(REG_RX_HEADER, (cfg.status << 16) | 32'(board.last_mfc), "idle output");
    $display("%s: counters %p", cfg.name, counts);
    end_pass();

    // the model pairs its frames when the pass closes
    check(board.model_compared >= cfg.frames - source.lock_frame, $sformatf(
          "%s: %0d frames compared with the model", cfg.name, board.model_compared));
  endtask

  // Debug: window counters of the design and the model after the pass of every block. The
  // input pauses once frame f's first codeword and one more word are in. The design has then
  // run the pass of block f-1, and the model, which decodes a frame once it is whole, that of
  // block f-2, so the design's figures are printed a frame later beside the model's.
  task automatic trace_window();
    logic [31:0] flips  [2];
    logic [31:0] stale  [2];
    logic [31:0] refused[2];
    for (int unsigned f = 1; f < source.limit; f++) begin
      driver.pause_at = longint'(driver.word_of(longint'(f) * FRAME_LLRS + INNER_N - 1)) + 2;
      while (!watchdog_fired && !driver.done() && !driver.paused()) @(negedge clk);
      if (driver.done() || watchdog_fired) break;
      repeat (400) @(negedge clk);
      flips[0]   = flips[1];
      stale[0]   = stale[1];
      refused[0] = refused[1];
      reg_read(REG_CNT_SC_FLIPS, flips[1]);
      reg_read(REG_CNT_STALE, stale[1]);
      reg_read(REG_CNT_REFUSED, refused[1]);
      if (f >= 2)
        $display(
            "[%0d] up to the pass of block %0d: flips %0d/%0d, stale %0d/%0d, refused %0d/%0d (design/model)",
            cycle,
            f - 2,
            flips[0],
            bfec_rx_counter(
                MODEL_SC_FLIPS
            ),
            stale[0],
            bfec_rx_counter(
                MODEL_STALE
            ),
            refused[0],
            bfec_rx_counter(
                MODEL_REFUSED
            )
        );
      driver.pause_at = -1;
    end
  endtask

  // Register reset values from the first cycle after reset, then accesses under traffic,
  // then a transfer whose access phase is the first cycle after a second reset.
  task automatic test_apb_access(tb_cfg first);
    tb_apb_req reqs[$];
    tb_apb_req req;
    logic [11:0] addr;
    reg_access_e access;
    logic [31:0] reset_value;
    logic [31:0] writable;
    logic [31:0] data;
    longint clear_cycle;

    // RESET VALUES
    new_pass(first);
    running = 1;
    for (int unsigned i = 0; i < REG_COUNT; i++) begin
      reg_info(i, addr, access, reset_value, writable);
      req = new(0, addr, '0, '0);
      apb_post(req);
      reqs.push_back(req);
    end
    reset_design(RESET_CYCLES);
    announce();
    apb_wait(reqs[REG_COUNT-1]);
    check(reqs[0].setup_cycle == reset_release_cycle, $sformatf(
          "first read set up in cycle %0d, reset ended before cycle %0d",
          reqs[0].setup_cycle,
          reset_release_cycle
          ));
    foreach (reqs[i]) begin
      reg_info(i, addr, access, reset_value, writable);
      check_response(reqs[i], 0);
      check(reqs[i].waits == 0, $sformatf("read %s: %0d wait states", reg_name(addr), reqs[i].waits
            ));
      check(reqs[i].rdata === reset_value, $sformatf(
            "%s reads %h after reset, reset value %h", reg_name(addr), reqs[i].rdata, reset_value));
      if (i > 0)
        check(reqs[i].setup_cycle == reqs[i-1].access_cycle + 1, $sformatf(
              "read %s not back to back", reg_name(addr)));
    end

    // the receive path's defaults, field by field
    data = reqs[3].rdata;
    check(data[6:0] == FR_THRESH_DEF && data[10:8] == N_LOCK_DEF && data[18:16] == N_LOSS_DEF,
          $sformatf("FR_CFG %h after reset differs from the receive configuration defaults", data));
    data = reqs[4].rdata;
    check(data[6:0] == REL_THRESH_DEF && data[13:8] == N_BURST_DEF, $sformatf(
          "REL_CFG %h after reset differs from the receive configuration defaults", data));

    // READ BACK UNDER TRAFFIC
    wait_frames_out(2);
    wait_mid_packet();
    req = new(0, REG_CNT_FRAME_OUT, '0, '0);
    apb_post(req);
    apb_wait(req);
    check_response(req, 0);
    check(longint'(req.rdata) == sink.lasts_until(req.setup_cycle), $sformatf(
          "CNT_FRAME_OUT reads %0d in mid-packet, %0d frames out",
          req.rdata,
          sink.lasts_until(
              req.setup_cycle
          )
          ));
    reg_expect(REG_RX_STATE, RX_STATE_LOCKED, "under traffic");
    reg_expect(REG_CNT_INNER_CORR, 0, "noise-free traffic");
    reg_expect(REG_CNT_SC_FLIPS, 0, "noise-free traffic");
    reg_expect(REG_CNT_LOCK, 1, "under traffic");

    // writes with byte strobes, each read back in the next transfer
    reqs = {};
    reqs.push_back(apb_req(1, REG_IRQ_ENABLE, 32'h0000_05a5, 4'h1));
    reqs.push_back(apb_req(0, REG_IRQ_ENABLE, '0, '0));
    reqs.push_back(apb_req(1, REG_IRQ_ENABLE, 32'hffff_fe00, 4'h2));
    reqs.push_back(apb_req(0, REG_IRQ_ENABLE, '0, '0));
    reqs.push_back(apb_req(1, REG_IRQ_ENABLE, 32'h0, 4'hf));
    reqs.push_back(apb_req(0, REG_IRQ_ENABLE, '0, '0));
    reqs.push_back(apb_req(1, REG_TX_STATUS, 32'h1234_5678, 4'hf));
    reqs.push_back(apb_req(0, REG_TX_STATUS, '0, '0));
    reqs.push_back(apb_req(1, REG_TX_STATUS, 32'hffff_ff00, 4'he));
    reqs.push_back(apb_req(0, REG_TX_STATUS, '0, '0));
    reqs.push_back(apb_req(1, REG_BER_CFG, 32'hffff_fff3, 4'hf));
    reqs.push_back(apb_req(0, REG_BER_CFG, '0, '0));
    reqs.push_back(apb_req(1, REG_BER_CFG, 32'ha, 4'hf));
    reqs.push_back(apb_req(0, REG_BER_CFG, '0, '0));
    reqs.push_back(apb_req(1, REG_CTRL, CTRL_RX_EN, 4'hf));
    reqs.push_back(apb_req(0, REG_CTRL, '0, '0));
    reqs[1].prot = 3'b111;
    foreach (reqs[i]) apb_post(reqs[i]);
    apb_wait(reqs[$]);
    foreach (reqs[i]) begin
      check_response(reqs[i], 0);
      if (i > 0)
        check(reqs[i].setup_cycle == reqs[i-1].access_cycle + 1, $sformatf(
              "%s of %s not back to back", reqs[i].write ? "write" : "read", reg_name(reqs[i].addr)
              ));
    end
    check(reqs[1].rdata === 32'h0a5, $sformatf(
          "IRQ_ENABLE reads %h after a byte 0 write", reqs[1].rdata));
    check(reqs[3].rdata === 32'h6a5, $sformatf(
          "IRQ_ENABLE reads %h after a byte 1 write", reqs[3].rdata));
    check(reqs[5].rdata === 32'h0, $sformatf("IRQ_ENABLE reads %h after a clear", reqs[5].rdata));
    check(reqs[7].rdata === 32'h78, $sformatf("TX_STATUS reads %h", reqs[7].rdata));
    check(reqs[9].rdata === 32'h78, $sformatf(
          "TX_STATUS reads %h after a write without byte 0", reqs[9].rdata));
    check(reqs[11].rdata === 32'h3, $sformatf("BER_CFG reads %h", reqs[11].rdata));
    check(reqs[13].rdata === 32'ha, $sformatf("BER_CFG reads %h", reqs[13].rdata));
    check(reqs[15].rdata === CTRL_RX_EN, $sformatf("CTRL reads %h", reqs[15].rdata));

    // framer and handoff settings written back with the value read
    reg_read(REG_FR_CFG, data);
    reg_write(REG_FR_CFG, data);
    reg_expect(REG_FR_CFG, data, "after writing it back");
    reg_read(REG_REL_CFG, data);
    reg_write(REG_REL_CFG, data);
    reg_expect(REG_REL_CFG, data, "after writing it back");

    // refused accesses, where a misaligned write of zero to CTRL would stop the receive path
    reg_refused(0, 12'h01c, '0);
    reg_refused(0, 12'h028, '0);
    reg_refused(0, 12'h03c, '0);
    reg_refused(0, 12'h0c0, '0);
    reg_refused(0, 12'hffc, '0);
    reg_refused(0, REG_CTRL + 12'h1, '0);
    reg_refused(1, REG_CTRL + 12'h2, '0);
    reg_refused(1, 12'h01c, '1);
    reg_refused(1, REG_ID, '0);
    reg_refused(1, REG_VERSION, '0);
    reg_refused(1, REG_RX_STATE, '1);
    reg_refused(1, REG_BER_STATUS, '1);
    reg_expect(REG_ID, 32'h4246_4543, "after a refused write");
    reg_expect(REG_CTRL, CTRL_RX_EN, "after a refused write");
    reg_expect(REG_RX_STATE, RX_STATE_LOCKED, "after a refused write");

    // write one to clear
    reg_read(REG_IRQ_STATUS, data);
    check(data[0] === 1'b1, $sformatf("IRQ_STATUS %h after lock", data));
    reg_write(REG_IRQ_STATUS, '0);
    reg_write(REG_IRQ_STATUS, IRQ_LOCK, 4'h0);
    reg_read(REG_IRQ_STATUS, data);
    check(data[0] === 1'b1, "IRQ_STATUS.LOCK cleared by a write of 0 or without its byte strobe");
    reg_write(REG_IRQ_STATUS, IRQ_LOCK, 4'h1);
    reg_read(REG_IRQ_STATUS, data);
    check(data[0] === 1'b0, "IRQ_STATUS.LOCK not cleared by writing 1");

    // a counter cleared in mid-packet counts the frames out after the clear
    wait_mid_packet();
    req = new(1, REG_CNT_FRAME_OUT, 32'h1234_5678, 4'h0);
    apb_post(req);
    apb_wait(req);
    check_response(req, 0);
    clear_cycle = req.access_cycle;
    wait_frames_out(board.out_frames + 2);
    wait_mid_packet();
    req = new(0, REG_CNT_FRAME_OUT, '0, '0);
    apb_post(req);
    apb_wait(req);
    check_response(req, 0);
    check(longint'(req.rdata) == sink.lasts_until(req.setup_cycle) - sink.lasts_until(clear_cycle),
          $sformatf(
          "CNT_FRAME_OUT reads %0d, %0d frames out since it was cleared",
          req.rdata,
          sink.lasts_until(
              req.setup_cycle
          ) - sink.lasts_until(
              clear_cycle
          )
          ));

    run_to_end();
    reg_expect(REG_RX_HEADER, (cfg.status << 16) | 32'(board.last_mfc), "idle output");
    end_pass();

    // ACCESS PHASE AT THE END OF A RESET
    reqs = {};
    reqs.push_back(apb_req(0, REG_CTRL, '0, '0));
    reqs[0].start = APB_IN_LAST_RESET_CYCLE;
    reqs.push_back(apb_req(1, REG_IRQ_ENABLE, 32'h3, 4'hf));
    reqs.push_back(apb_req(0, REG_IRQ_ENABLE, '0, '0));
    foreach (reqs[i]) apb_post(reqs[i]);
    reset_design(RESET_CYCLES);
    apb_wait(reqs[$]);
    foreach (reqs[i]) check_response(reqs[i], 0);
    check(reqs[0].setup_cycle == reset_release_cycle - 1, $sformatf(
          "read of CTRL set up in cycle %0d, not the last reset cycle", reqs[0].setup_cycle));
    check(reqs[0].waits == 1, $sformatf(
          "read of CTRL over the end of reset: %0d wait states, 1 expected", reqs[0].waits));
    check(reqs[0].rdata === CTRL_RX_EN, $sformatf("CTRL reads %h after reset", reqs[0].rdata));
    check(reqs[1].setup_cycle == reqs[0].access_cycle + 1, "write after reset not back to back");
    check(reqs[1].waits == 0, "write after reset waited");
    check(reqs[2].rdata === 32'h3, $sformatf("IRQ_ENABLE reads %h", reqs[2].rdata));
  endtask

  // RX_EN cleared in an output packet, with a beat waiting for tready, and set again with the
  // word that carries the first LLR of frame rx_on_frame in the first cycle it applies.
  // With stall set, tready is held low from the cycle before the write until well after RX_EN
  // falls, so the disable meets a packet that stays stalled.
  task automatic test_rx_disable(tb_cfg first, bit stall);
    start_pass(first);
    while (!watchdog_fired && !(driver.current != null && driver.current.index ==
                                cfg.rx_off_frame && driver.pos >= 64 * LANES &&
                                sink.beat_count >= 20 && sink.beat_count <= 200 && cycle % 8 == 4))
      @(negedge clk);
    driver.pause_at = longint'(driver.word_of(longint'(cfg.rx_on_frame) * FRAME_LLRS));
    if (stall) begin
      sink.stall_first = cycle + 2;
      sink.stall_last  = cycle + 1 + OFF_STALL_CYCLES;
    end
    reg_write(REG_CTRL, '0, 4'hf, APB_RX_OFF);
    repeat (2) @(negedge clk);
    $display("[%0d] %s: RX_EN cleared from cycle %0d in an output packet, %s", cycle, cfg.name,
             sink.off_cycle, sink.off_held ? "with a beat waiting for tready" : "no beat waiting");
    reg_expect(REG_CTRL, '0, "receive path disabled");
    repeat (8) @(negedge clk);
    reg_expect(REG_RX_STATE, '0, "receive path disabled");
    while (!watchdog_fired && !driver.paused()) @(negedge clk);
    reg_write(REG_CTRL, CTRL_RX_EN, 4'hf, APB_RX_ON);
    $display("[%0d] %s: RX_EN set, from cycle %0d on, whose word holds the start of frame %0d",
             cycle, cfg.name, cycle + 2, cfg.rx_on_frame);
    run_to_end();
    check_relock(cfg.rx_on_frame, rx_on_cycle, "RX_EN applies");
    check(sink.closed == 1, $sformatf("%0d packets closed early, 1 expected", sink.closed));
    if (stall) begin
      check(sink.off_held, "no beat was waiting for tready when RX_EN fell");
      check(sink.off_cycle > sink.stall_first && sink.off_cycle + 4 <= sink.stall_last,
            $sformatf("RX_EN fell in cycle %0d, outside the stall from %0d to %0d",
                      sink.off_cycle, sink.stall_first, sink.stall_last));
    end
    end_pass();
  endtask

  // A global reset in an output packet, and a new stream whose first alignment word goes in
  // at lane 0 in the first cycle after it, while the reset cycles carry decoy words.
  task automatic test_reset_midtraffic(tb_cfg first);
    tb_apb_req reqs[$];
    logic [11:0] addr;
    reg_access_e access;
    logic [31:0] reset_value;
    logic [31:0] writable;
    start_pass(first);
    wait_frames_out(2);
    while (!watchdog_fired && !(sink.beat_count >= 60 && sink.beat_count <= 180 &&
                                driver.pos >= 100 * LANES))
      @(negedge clk);
    reset_left = cfg.reset_cycles;
    $display(
        "[%0d] %s: reset of %0d cycles in beat %0d of an output packet and word %0d of frame %0d",
        cycle, cfg.name, cfg.reset_cycles, sink.beat_count, driver.pos / LANES,
        driver.current.index);

    // the old stream's last cycle has been sampled by now
    @(negedge clk);
    board.discard_pending(source.limit);
    close_pass();

    new_pass(after_reset_config(first));
    for (int unsigned i = 0; i < REG_COUNT; i++) begin
      reg_info(i, addr, access, reset_value, writable);
      reqs.push_back(apb_req(0, addr, '0, '0));
    end
    foreach (reqs[i]) apb_post(reqs[i]);
    do @(negedge clk); while (reset_left > 0 || rst_n !== 1'b1);
    announce();
    apb_wait(reqs[$]);
    check(reqs[0].setup_cycle == reset_release_cycle,
          "first read not in the first cycle after reset");
    foreach (reqs[i]) begin
      reg_info(i, addr, access, reset_value, writable);
      check_response(reqs[i], 0);
      check(reqs[i].rdata === reset_value, $sformatf(
            "%s reads %h after reset, reset value %h", reg_name(addr), reqs[i].rdata, reset_value));
    end
    run_to_end();
    check_relock(0, reset_release_cycle, "reset ended");
    end_pass();
  endtask

  // Write to IRQ_STATUS or IRQ_ENABLE and check o_irq in its access phase and the cycle after.
  task automatic irq_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit irq_access,
                           bit irq_next);
    reg_write(addr, data, strb);
    check(irq === irq_access, $sformatf(
          "o_irq %b in the access phase of a write of %h to %s", irq, data, reg_name(addr)));
    @(negedge clk);
    check(irq === irq_next, $sformatf(
          "o_irq %b after a write of %h (strobes %b) to %s", irq, data, strb, reg_name(addr)));
  endtask

  // IRQ_STATUS read, with o_irq in the setup cycle equal to the enabled status bits.
  task automatic irq_status_read(logic [31:0] enable, output logic [31:0] status);
    tb_apb_req req;
    req = new(0, REG_IRQ_STATUS, '0, '0);
    apb_post(req);
    apb_wait(req);
    check_response(req, 0);
    status = req.rdata;
    check(req.irq_at_setup === |(status & enable), $sformatf(
          "o_irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", req.irq_at_setup, status, enable));
  endtask

  // The word of the first cycle after a receive reset holds a whole alignment word and the
  // word before it a decoy, so the framer locks N_LOCK-1 frames after that alignment word only
  // when the port took exactly the first word and no decoy. Cases without decoys skip it.
  function automatic void check_relock(int unsigned frame, longint first_cycle, string after);
    int relock;
    if (!cfg.decoys) return;
    relock = -1;
    for (int unsigned k = frame; k < source.frames.size() && relock < 0; k++)
    if (source.frames[k].released) relock = int'(k);
    check(source.frames[frame].aw_cycle == first_cycle + cfg.reset_gap, $sformatf(
          "the alignment word of frame %0d went in in cycle %0d, %s in cycle %0d",
          frame,
          source.frames[frame].aw_cycle,
          after,
          first_cycle + cfg.reset_gap
          ));
    check(last_decoy_cycle == first_cycle - 1, $sformatf(
          "the last decoy word went in in cycle %0d, %s in cycle %0d",
          last_decoy_cycle,
          after,
          first_cycle
          ));
    check(relock == int'(frame + N_LOCK_DEF - 1), $sformatf(
          "first frame out is %0d, the alignment word of frame %0d in cycle %0d gives lock on %0d",
          relock,
          frame,
          first_cycle,
          frame + N_LOCK_DEF - 1
          ));
  endfunction

  task automatic wait_aw(int unsigned frame, int unsigned margin);
    while (!watchdog_fired && !(source.frames.size() > frame && source.frames[frame].aw_cycle >= 0 &&
                                cycle >= source.frames[frame].aw_cycle + margin))
      @(negedge clk);
  endtask

  // Loss of lock raises o_irq through IRQ_ENABLE.LOSS, and write-one-to-clear drops it.
  task automatic test_irq_loss(tb_cfg first);
    logic [31:0] status;
    int unsigned loss;
    int unsigned relock;
    longint seen;
    start_pass(first);
    check(source.loss_frames.size() == 1 && source.lock_frames.size() == 2,
          "irq-loss: the stimulus does not hold one loss and one relock");
    loss   = source.loss_frames[0];
    relock = source.lock_frames[1];
    irq_write(REG_IRQ_ENABLE, IRQ_LOSS, 4'hf, 1'b0, 1'b0);
    irq_rise = -1;

    // loss of lock
    wait_aw(loss, IRQ_LATENCY_MAX);
    seen = source.frames[loss].aw_cycle;
    check(irq_rise > seen, $sformatf(
          "o_irq rose in cycle %0d, the missed alignment word of frame %0d went in in cycle %0d",
          irq_rise,
          loss,
          seen
          ));
    check(irq_rise >= 0 && irq_rise <= seen + IRQ_LATENCY_MAX, $sformatf(
          "o_irq not raised within %0d cycles of the missed alignment word", IRQ_LATENCY_MAX));
    $display("[%0d] %s: loss on frame %0d, o_irq %0d cycles after its alignment word", cycle,
             cfg.name, loss, irq_rise - seen);
    irq_status_read(IRQ_LOSS, status);
    check((status & (IRQ_LOSS | IRQ_LOCK)) === (IRQ_LOSS | IRQ_LOCK), $sformatf(
          "IRQ_STATUS %h after lock and loss", status));
    reg_expect(REG_CNT_LOSS, 1, "after the loss");
    reg_expect(REG_CNT_LOCK, 1, "after the loss");
    reg_expect(REG_RX_STATE, '0, "after the loss");

    // write one to clear
    irq_write(REG_IRQ_STATUS, IRQ_LOSS, 4'h0, 1'b1, 1'b1);
    irq_write(REG_IRQ_STATUS, '0, 4'hf, 1'b1, 1'b1);
    irq_write(REG_IRQ_STATUS, ~IRQ_LOSS, 4'hf, 1'b1, 1'b1);
    irq_status_read(IRQ_LOSS, status);
    check(status[1] === 1'b1, "IRQ_STATUS.LOSS cleared by writing 1 to the other bits");
    irq_write(REG_IRQ_STATUS, IRQ_LOSS, 4'h1, 1'b1, 1'b0);
    irq_status_read(IRQ_LOSS, status);
    check(status[1] === 1'b0, "IRQ_STATUS.LOSS not cleared by writing 1");
    irq_rise = -1;

    // relock sets LOCK, which stays masked until enabled
    wait_aw(relock, IRQ_LATENCY_MAX);
    check(irq_rise < 0, $sformatf("o_irq rose in cycle %0d with only LOSS enabled", irq_rise));
    irq_status_read(IRQ_LOSS, status);
    check(status[0] === 1'b1 && status[1] === 1'b0, $sformatf(
          "IRQ_STATUS %h after the relock", status));
    reg_expect(REG_CNT_LOCK, 2, "after the relock");
    reg_expect(REG_RX_STATE, RX_STATE_LOCKED, "after the relock");
    irq_write(REG_IRQ_ENABLE, IRQ_LOSS | IRQ_LOCK, 4'hf, 1'b0, 1'b1);
    irq_write(REG_IRQ_STATUS, IRQ_LOCK, 4'hf, 1'b1, 1'b0);
    irq_status_read(IRQ_LOSS | IRQ_LOCK, status);

    run_to_end();
    end_pass();
  endtask

  // Payload through the transmit path and its line back into the receiver. TX_EN is set in
  // the first cycle after reset, with the first packet already offered.
  task automatic start_loopback(tb_cfg run_cfg);
    tb_apb_req reqs[$];
    new_pass(run_cfg);
    running = 1;
    reqs.push_back(apb_req(1, REG_TX_STATUS, cfg.status, 4'hf));
    reqs.push_back(apb_req(1, REG_CTRL, CTRL_RX_EN | CTRL_TX_EN, 4'hf));
    reqs[1].action = APB_TX_ON;
    foreach (reqs[i]) apb_post(reqs[i]);
    reset_design(RESET_CYCLES);
    announce();
    apb_wait(reqs[$]);
    foreach (reqs[i]) check_response(reqs[i], 0);
  endtask

  task automatic finish_loopback();
    run_to_end();
    check(tx.first_ready >= 0, "o_tx_tready never rose after TX_EN was set");
    $display("%s: o_tx_tready first high %0d cycles after TX_EN applied", cfg.name,
             tx.first_ready - tx.enable_cycle);
    check(tx.captured >= cfg.frames, $sformatf(
          "%0d line frames sent for %0d frames checked", tx.captured, cfg.frames));
    reg_expect(REG_CNT_TX_LEN_ERR, short_packets() + long_packets(), "the packets sent");
    if (cfg.quiet > 0)
      reg_expect(REG_RX_HEADER, (cfg.status << 16) | 32'(board.last_mfc), "idle output");
    end_pass();
  endtask

  function automatic int unsigned short_packets();
    int unsigned count = 0;
    for (int unsigned k = 0; k < source.tx_next; k++)
    if (cfg.packet_beats(k) < BEATS_PER_FRAME) count++;
    return count;
  endfunction

  function automatic int unsigned long_packets();
    int unsigned count = 0;
    for (int unsigned k = 0; k < source.tx_next; k++)
    if (cfg.packet_beats(k) > BEATS_PER_FRAME) count++;
    return count;
  endfunction

  // Short and long packets on the transmit port, counted apart and together, with
  // IRQ_STATUS.TX_LEN raising o_irq. The counts are those of the packets the testbench sent.
  task automatic test_tx_counters(tb_cfg first);
    int unsigned first_bad;
    logic [31:0] status;
    start_loopback(first);
    first_bad = source.limit;
    foreach (cfg.tx_beats[k]) if (k < first_bad) first_bad = k;
    irq_write(REG_IRQ_ENABLE, IRQ_TX_LEN, 4'hf, 1'b0, 1'b0);
    irq_rise = -1;

    // whole packets up to the first wrong one raise nothing
    while (!watchdog_fired && !(tx.packet != null && tx.packet.index == first_bad)) @(negedge clk);
    check(irq_rise < 0, $sformatf(
          "o_irq rose in cycle %0d, before packet %0d, the first of a wrong length, was offered",
          irq_rise,
          first_bad
          ));
    run_to_end();

    check(short_packets() > 0 && long_packets() > 0,
          "tx-counters: the stimulus holds no short or no long packet");
    reg_expect(REG_CNT_TX_FRAME, tx.captured, "line frames sent");
    reg_expect(REG_CNT_TX_SHORT, short_packets(), "short packets sent");
    reg_expect(REG_CNT_TX_LONG, long_packets(), "long packets sent");
    check(irq_rise >= 0, "o_irq never rose with IRQ_ENABLE.TX_LEN set");
    irq_status_read(IRQ_TX_LEN, status);
    check(status[10] === 1'b1, $sformatf("IRQ_STATUS %h after length errors", status));
    irq_write(REG_IRQ_STATUS, IRQ_TX_LEN, 4'h2, 1'b1, 1'b0);

    // a counter cleared while the path is idle reads zero, the others keep counting
    reg_write(REG_CNT_TX_SHORT, '0);
    reg_expect(REG_CNT_TX_SHORT, '0, "after a clear");
    reg_expect(REG_CNT_TX_LONG, long_packets(), "after a clear of CNT_TX_SHORT");
    reg_expect(REG_CNT_TX_LEN_ERR, short_packets() + long_packets(),
               "after a clear of CNT_TX_SHORT");
    finish_loopback();
  endtask

  localparam logic [3:0] BER_STEP_K = 4'd2;  // windows of four frames
  localparam int unsigned BER_STEP_WINDOW = 2;  // window that starts with the step
  localparam real BER_STEP_HIGH = 1.0e-2;
  localparam int unsigned TX_RESET_FRAME = 5;  // packet in which tx-reset resets the design

  // The channel BER steps up tenfold at a window boundary. Every window read over APB while the
  // frames pass must hold exactly the inner corrections the model made in its own frames, so
  // the window that holds the step already shows it.
  task automatic test_ber_step(tb_cfg first);
    tb_apb_req req;
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] again;
    logic [7:0] windows;
    longint unsigned totals[$];
    int unsigned step;

    new_pass(first);
    running = 1;
    track_corrections = 1;
    req = new(1, REG_BER_CFG, BER_STEP_K, 4'hf);
    apb_post(req);
    reset_design(RESET_CYCLES);
    announce();
    apb_wait(req);
    check_response(req, 0);

    // the step, once the frame before it has been built
    step = source.lock_frame + BER_STEP_WINDOW * (1 << BER_STEP_K);
    while (!watchdog_fired && source.next_frame < step) @(negedge clk);
    cfg.pre_ber = BER_STEP_HIGH;
    $display("[%0d] %s: channel BER %g from frame %0d on", cycle, cfg.name, cfg.pre_ber, step);

    // every window as it completes
    windows = 0;
    while (!watchdog_fired && !board.finished()) begin
      repeat (32) @(negedge clk);
      reg_read(REG_BER_STATUS, status);
      if (status[23:16] == windows) continue;
      reg_read(REG_BER_COUNT, count);
      reg_read(REG_BER_STATUS, again);
      check(again === status, $sformatf(
            "BER_STATUS %h changed to %h while BER_COUNT was read", status, again));
      check(status[23:16] == windows + 8'd1 && status[3:0] == BER_STEP_K && status[8] === 1'b1,
            $sformatf("BER_STATUS %h after window %0d", status, windows));
      windows = status[23:16];
      totals.push_back(count);
    end
    run_to_end();

    // Window w holds model frames 2^K w to 2^K (w+1) - 1, with exactly their inner
    // corrections. Staircase flips and outer corrections count when they happen, so a window
    // also holds some of those of its own frames and of the eight before them.
    check(totals.size() > BER_STEP_WINDOW, $sformatf(
          "%0d windows completed, the step is in window %0d", totals.size(), BER_STEP_WINDOW));
    foreach (totals[w]) begin
      longint unsigned inner;
      longint unsigned later;
      int unsigned first_frame;
      int unsigned last_frame;
      first_frame = w * (1 << BER_STEP_K);
      last_frame  = first_frame + (1 << BER_STEP_K) - 1;
      if (last_frame + 2 > board.model.outer_of.size()) break;
      inner = 0;
      later = 0;
      for (int unsigned k = first_frame; k <= last_frame; k++) inner += board.model.inner_of[k];
      for (int k = int'(first_frame) - 8; k <= int'(last_frame) + 1; k++)
      if (k >= 0) later += board.model.flips_at[k] + board.model.outer_of[k];
      $display(
          "%s: window %0d (frames %0d to %0d): BER_COUNT %0d, model inner %0d, later stages up to %0d",
          cfg.name, w, source.lock_frame + first_frame, source.lock_frame + last_frame, totals[w],
          inner, later);
      check(totals[w] >= inner && totals[w] <= inner + later, $sformatf(
            "window %0d: BER_COUNT %0d, the model made %0d inner corrections in its frames and up to %0d later",
            w,
            totals[w],
            inner,
            later
            ));
    end
    check(
        totals.size() > BER_STEP_WINDOW && totals[BER_STEP_WINDOW] > 4 * totals[BER_STEP_WINDOW-1],
        "the window that holds the step does not show it");
    end_pass();
    track_corrections = 0;
  endtask

  // A global reset while the transmit path sends, in the middle of a packet and of a line
  // frame. TX_EN is set again in the first cycle after reset, and a new stream follows.
  task automatic test_tx_reset(tb_cfg first);
    tb_cfg next;
    tb_apb_req reqs[$];
    start_loopback(first);
    while (!watchdog_fired && !(tx.packet != null && tx.packet.index == TX_RESET_FRAME &&
                                tx.beat >= 100 && tx.words >= 16))
      @(negedge clk);
    reset_left = RESET_CYCLES;
    $display("[%0d] %s: reset in beat %0d of packet %0d with %0d words of line frame %0d sent",
             cycle, cfg.name, tx.beat, tx.packet.index, tx.words, tx.captured);

    // the old stream's last cycle has been sampled by now
    @(negedge clk);
    board.discard_pending(source.limit);
    close_pass();

    next = test_config(first.name, first.frames);
    next.seed = first.seed + 10;
    new_pass(next);
    reqs.push_back(apb_req(1, REG_TX_STATUS, cfg.status, 4'hf));
    reqs.push_back(apb_req(1, REG_CTRL, CTRL_RX_EN | CTRL_TX_EN, 4'hf));
    reqs[1].action = APB_TX_ON;
    foreach (reqs[i]) apb_post(reqs[i]);
    do @(negedge clk); while (reset_left > 0 || rst_n !== 1'b1);
    announce();
    apb_wait(reqs[$]);
    foreach (reqs[i]) check_response(reqs[i], 0);
    check(reqs[0].setup_cycle == reset_release_cycle, $sformatf(
          "TX_STATUS write set up in cycle %0d, reset ended before cycle %0d",
          reqs[0].setup_cycle,
          reset_release_cycle
          ));
    finish_loopback();
  endtask

  task automatic test_loopback(tb_cfg first);
    start_loopback(first);
    finish_loopback();
  endtask

  // TX_EN cleared and set again. Between packets, once the line has sent the last frame in
  // full, the receiver sees a new stream straight after the old one and stays locked. In the
  // middle of a packet and of a line frame, the frames not fully sent are abandoned, and the
  // receiver is given only whole line frames.
  task automatic test_tx_restart(tb_cfg first);
    start_loopback(first);
    if (cfg.tx_cut)
      while (!watchdog_fired && !(tx.packet != null && tx.packet.index == cfg.tx_restart_frame - 1 &&
                                  tx.beat >= 100 && tx.words >= 16))
        @(negedge clk);
    else
      while (!watchdog_fired && !(tx.captured == cfg.tx_restart_frame && tx.words == 0 &&
                                  tx.packet == null))
        @(negedge clk);
    reg_write(REG_CTRL, CTRL_RX_EN, 4'hf, APB_TX_OFF);
    repeat (16) @(negedge clk);
    $display("[%0d] %s: TX_EN cleared from cycle %0d, %0d frames abandoned", cycle, cfg.name,
             tx.disable_cycle, tx.abandoned);
    reg_write(REG_CTRL, CTRL_RX_EN | CTRL_TX_EN, 4'hf, APB_TX_ON);
    tx.release_hold();
    run_to_end();
    reg_expect(REG_CNT_LOCK, 1, "a new stream on a locked line");
    reg_expect(REG_CNT_LOSS, 0, "a new stream on a locked line");
    finish_loopback();
  endtask

  // Streams switched in at a loss of lock, one valid word further from it each time. The
  // input waits for FR_CFG, and the model takes the same configuration.
  task automatic test_stream_switch(tb_cfg first);
    tb_apb_req req;
    logic [31:0] counts[CNT_COUNT];
    int unsigned streams;
    int unsigned lost;
    int unsigned expected;
    new_pass(first);
    running = 1;
    driver.pause_at = 0;
    req = apb_req(1, REG_FR_CFG, cfg.fr_cfg_value(), 4'hf);
    apb_post(req);
    bfec_rx_config(cfg.fr_thresh, cfg.n_lock, cfg.n_loss, REL_THRESH_DEF, N_BURST_DEF);
    reset_design(RESET_CYCLES);
    announce();
    apb_wait(req);
    check_response(req, 0);
    driver.pause_at = -1;
    run_to_end();

    // every switch where it was placed
    streams = cfg.switches + 1;
    for (int unsigned s = 0; s < streams; s++) begin
      tb_frame frame;
      frame = source.frames[source.lock_frames[s]];
      check(frame.first_lane == source.lane_of[s], $sformatf(
            "stream %0d begins at lane %0d, planned %0d", s, frame.first_lane, source.lane_of[s]));
      if (s == 0) continue;
      lost = source.loss_frames[s-1];
      check(frame.first_word - source.frames[lost].first_word == longint'(source.switch_words(s)),
            $sformatf(
            "stream %0d begins %0d words after the lost frame of stream %0d, planned %0d",
            s, frame.first_word - source.frames[lost].first_word, s - 1, source.switch_words(s)));
      $display("%s: stream %0d at lane %0d, counter %0d, in word %0d from the first word of frame %0d",
               cfg.name, s, frame.first_lane, frame.mfc, source.switch_words(s), lost);
    end

    model_counters(counts);
    reg_expect(REG_FR_CFG, cfg.fr_cfg_value(), "idle output");
    reg_expect(REG_RX_STATE, '0, "input ended in zero LLRs");
    expect_counter(counts, REG_CNT_LOCK, source.lock_frames.size(), "the stimulus");
    expect_counter(counts, REG_CNT_LOSS, source.loss_frames.size(), "the stimulus");
    expected = SWITCH_FRAMES * streams;
    check(board.out_frames == expected && board.flagged == 0, $sformatf(
          "%0d frames out, %0d of them flagged, %0d expected unflagged",
          board.out_frames, board.flagged, expected));
    end_pass();
    check(board.model_compared == expected, $sformatf(
          "%0d frames compared with the model, %0d expected", board.model_compared, expected));
  endtask

  initial begin
    string name;
    int unsigned long_frames;
    int unsigned frames;
    int unsigned watchdog;
    int unsigned switches;
    int unsigned distance;
    tb_cfg first;

    if (!$value$plusargs("test=%s", name)) name = "noise-free";
    if (!$value$plusargs("long_frames=%d", long_frames)) long_frames = LONG_FRAMES_DEF;
    first = test_config(name, long_frames);
    if (first == null) $fatal(1, "unknown test %s", name);
    if ($value$plusargs("frames=%d", frames)) first.frames = frames;
    if ($value$plusargs("watchdog=%d", watchdog)) first.watchdog = watchdog;
    if ($test$plusargs("known_check")) known_check = 1;

    // Debug: +switches=N +switch_distance=K runs N switches from distance K on.
    if (first.switches > 0) begin
      switches = first.switches;
      distance = first.switch_distance;
      void'($value$plusargs("switches=%d", switches));
      void'($value$plusargs("switch_distance=%d", distance));
      // a distance of a whole frame would reach the lost stream's next alignment word
      if (switches == 0 || distance == 0 || distance + switches > FRAME_CYCLES)
        $fatal(1, "%s: at least one switch, at distances from 1 to %0d", name, FRAME_CYCLES - 1);
      first.set_switches(switches, distance);
    end

    case (name)
      "gap-invariance": test_gap_invariance(first, long_frames);
      "counters": test_counters(first);
      "apb-access": test_apb_access(first);
      "rx-disable": test_rx_disable(first, 0);
      "rx-abort": test_rx_disable(first, 1);
      "reset-midtraffic": test_reset_midtraffic(first);
      "irq-loss": test_irq_loss(first);
      "loopback", "loopback-awgn", "tx-align-like": test_loopback(first);
      "tx-restart", "tx-cut": test_tx_restart(first);
      "tx-counters": test_tx_counters(first);
      "reset-one-cycle", "reset-gap": test_reset_midtraffic(first);
      "rx-enable-gap": test_rx_disable(first, 0);
      "gaps-one-cycle", "gaps-edges", "gaps-edges-split": test_garbage_gaps(first);
      "ber-step": test_ber_step(first);
      "erasure-places", "listed-errors": test_impairment_counters(first);
      "awgn-5e2-frames": test_noisy_frames(first);
      "tx-reset": test_tx_reset(first);
      "stream-switch", "stream-switch-lock0": test_stream_switch(first);
      "x-start": begin
        known_check = 1;
        run_pass(first);
        check(unknown_at_start,
              "x-start: the control outputs were known before the first clock edge");
      end
      default: run_pass(first);
    endcase
    if (known_check)
      $display(
          "%s: control outputs checked in %0d cycles out of reset, unknown in %0d",
          name,
          known_cycles,
          unknown_cycles
      );

    total_errors += own_errors;
    total_checks += own_checks;
    if (watchdog_fired) total_errors++;
    if (total_checks == 0) $fatal(1, "%s: nothing was checked", name);
    if (total_errors > 0)
      $fatal(1, "%s: %0d errors in %0d checks", name, total_errors, total_checks);
    $display("TEST PASSED %s: %0d checks", name, total_checks);
    $finish;
  end

  // KNOWN CONTROL OUTPUTS
  initial begin
    #(CLK_PERIOD / 4);
    unknown_at_start = $isunknown({rx_tvalid, tx_tready, line_valid, pready, irq});
  end

  always @(posedge clk) begin
    logic [7:0] control;
    if (known_check && rst_n === 1'b1) begin
      control = {rx_tvalid, rx_tlast, rx_tuser, tx_tready, line_valid, pready, pslverr, irq};
      known_cycles++;
      own_checks++;
      if ($isunknown(control)) begin
        unknown_cycles++;
        own_errors++;
        if (unknown_cycles <= 8)
          $error(
              "%0d cycles after reset: o_rx_tvalid %b, o_rx_tlast %b, o_rx_tuser %b, o_tx_tready %b, o_line_valid %b, o_pready %b, o_pslverr %b, o_irq %b",
              known_cycles,
              control[7],
              control[6],
              control[5],
              control[4],
              control[3],
              control[2],
              control[1],
              control[0]
          );
      end
    end
  end

  // ASSERTIONS
  a_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !running)
    rst_n && rx_tvalid && !rx_tready |=> rx_tvalid && $stable(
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

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!armed) !$past(
      rst_n
  ) |-> !rx_tvalid && !tx_tready && !line_valid && !pready && !irq)
  else $error("an output active in reset");
  a_apb_ready :
  assert property (@(posedge clk) disable iff (!armed) pready === ($past(
      psel
  ) && !$past(
      pready
  ) && $past(
      rst_n
  ) && rst_n))
  else $error("PREADY %b, not one cycle after a setup phase out of reset", pready);
  a_apb_known :
  assert property (@(posedge clk) disable iff (!armed) pready |-> !$isunknown({prdata, pslverr}))
  else $error("unknown PRDATA or PSLVERR with PREADY");
  a_irq_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(irq))
  else $error("unknown o_irq");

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
  bit cov_write;
  bit cov_error;
  int unsigned cov_access;
  int unsigned cov_waits;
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

  covergroup cg_apb;
    coverpoint cov_write;
    coverpoint cov_error;
    coverpoint cov_access {
      bins ro = {REG_RO};
      bins rw = {REG_RW};
      bins w1c = {REG_W1C};
      bins clr = {REG_CLR};
      bins unmapped = {REG_COUNT};
    }
    coverpoint cov_waits {bins none = {0}; bins one = {1};}
    write_access_error: cross cov_write, cov_access, cov_error;
  endgroup

  cg_run cov_run = new;
  cg_impairment cov_impairment = new;
  cg_beat cov_beat = new;
  cg_frame cov_frame = new;
  cg_apb cov_apb = new;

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

  function automatic void sample_apb(tb_apb_req req);
    logic [11:0] addr;
    reg_access_e access;
    logic [31:0] reset_value;
    logic [31:0] writable;
    cov_write  = req.write;
    cov_error  = req.error;
    cov_waits  = req.waits;
    cov_access = REG_COUNT;
    for (int unsigned i = 0; i < REG_COUNT; i++) begin
      reg_info(i, addr, access, reset_value, writable);
      if (addr == req.addr) cov_access = access;
    end
    cov_apb.sample();
  endfunction

  function automatic void sample_frame(bit user);
    cov_user = user;
    cov_after_drop = (board.drops != drops_seen);
    drops_seen = board.drops;
    cov_frame.sample();
  endfunction

endmodule
