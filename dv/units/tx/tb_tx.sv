module tb_tx;
  import bfec_pkg::*;

  import "DPI-C" function void tbt_reset();
  import "DPI-C" function void tbt_payload_clear();
  import "DPI-C" function void tbt_payload_beat(
    input int beat,
    input int unsigned words[AXIS_W/32]
  );
  import "DPI-C" function void tbt_frame(
    input int mfc,
    input int status,
    input int start
  );
  import "DPI-C" function void tbt_line_word(
    input int t,
    output int unsigned words[LANES/32]
  );

  localparam int BEAT_INTS = AXIS_W / 32;
  localparam int LINE_INTS = LANES / 32;
  localparam int LAST_KEEP_BYTES = LAST_BEAT_BITS / 8;
  localparam int MAX_LATENCY = 10;  // first beat accepted to first line word, idle path
  localparam int IDLE_END = 64;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tx_en = 1'b1;
  logic cut_clear = 1'b0;  // i_tx_en held low by a cut
  logic [STATUS_W-1:0] status = '0;
  logic tvalid = 1'b0;
  logic tready;
  logic [AXIS_W-1:0] tdata = '0;
  logic [AXIS_KEEP_W-1:0] tkeep = '0;
  logic tlast = 1'b0;
  logic line_valid;
  logic line_ready = 1'b1;
  logic [LANES-1:0] line_bits;
  logic ev_frame;
  logic ev_short;
  logic ev_long;

  always #1 clk = ~clk;

  bfec_tx u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tx_en(tx_en && !cut_clear),
      .i_tx_status(status),
      .i_tx_tvalid(tvalid),
      .o_tx_tready(tready),
      .i_tx_tdata(tdata),
      .i_tx_tkeep(tkeep),
      .i_tx_tlast(tlast),
      .o_line_valid(line_valid),
      .i_line_ready(line_ready),
      .o_line_bits(line_bits),
      .o_ev_frame(ev_frame),
      .o_ev_len_short(ev_short),
      .o_ev_len_long(ev_long)
  );

  // PACKETS
  class tx_packet;
    int beats;
    bit [AXIS_KEEP_W-1:0] keep_last;
    bit [AXIS_W-1:0] data[];

    function new(int length, int keep_bytes);
      beats = length;
      keep_last = '0;
      for (int b = 0; b < keep_bytes; b++) keep_last[b] = 1'b1;
      data = new[beats];
      foreach (data[i]) begin
        for (int w = 0; w < BEAT_INTS; w++) data[i][32*w+:32] = $urandom;
      end
    endfunction

    function bit [AXIS_KEEP_W-1:0] keep(int i);
      return (i == beats - 1) ? keep_last : '1;
    endfunction
  endclass

  function automatic bit [AXIS_W-1:0] keep_mask(bit [AXIS_KEEP_W-1:0] keep);
    bit [AXIS_W-1:0] mask;
    for (int b = 0; b < AXIS_KEEP_W; b++) mask[8*b+:8] = {8{keep[b]}};
    return mask;
  endfunction

  // SETTINGS OF THE CASE
  string case_name;
  int gap_pct = 0;  // chance of an idle payload cycle
  int stall_pct = 0;  // chance of line ready low
  bit status_every_cycle = 1'b0;
  bit check_rate = 1'b0;
  bit check_lengths = 1'b1;
  int watchdog = 40000;
  int offers_wanted = 0;

  // CUT PLAN
  // A cut clears i_tx_en for cut_cycles from cut_delay cycles after its trigger, a line word
  // of the frame on the line or a payload beat of the packet. The line ready of the cycles
  // ready_low_first to ready_low_last around the fall (0 is the first cycle with i_tx_en low)
  // is forced low and that of the cycle before the fall forced high if ready_last_high is set.
  typedef enum {
    TRIG_WORD,
    TRIG_BEAT
  } trig_e;

  bit cut_armed = 1'b0;
  trig_e cut_trig;
  int cut_point;
  int cut_delay;
  int cut_cycles;
  int ready_low_first;
  int ready_low_last;
  bit ready_last_high;
  int cut_start = -1;  // first cycle with i_tx_en low
  int cuts_done = 0;
  bit await_open = 1'b0;  // no line word since the last cut
  int opens_checked = 0;

  // EXPECTED LINE WORDS
  bit [LANES-1:0] exp_word[$];
  bit exp_last[$];
  bit exp_open[$];  // word 0 of the first frame of a stream
  int exp_frame[$];
  bit [LANES-1:0] dropped_word[$];  // words of frames abandoned by the last cut
  int exp_mfc = 0;
  bit exp_start = 1'b1;
  int frames_expected = 0;
  int frames_dropped = 0;
  int frame_serial = 0;

  // Builds the frame the way the path must: the first 239 beats, tkeep applied, zero padded.
  function automatic void expect_frame(tx_packet p, int frame_status);
    int unsigned words[BEAT_INTS];
    int unsigned line_ints[LINE_INTS];
    bit [AXIS_W-1:0] beat;
    bit [LANES-1:0] word;

    tbt_payload_clear();
    for (int i = 0; i < BEATS_PER_FRAME && i < p.beats; i++) begin
      beat = p.data[i] & keep_mask(p.keep(i));
      for (int w = 0; w < BEAT_INTS; w++) words[w] = beat[32*w+:32];
      tbt_payload_beat(i, words);
    end
    tbt_frame(exp_mfc, frame_status, int'(exp_start));

    for (int t = 0; t < FRAME_CYCLES; t++) begin
      tbt_line_word(t, line_ints);
      for (int w = 0; w < LINE_INTS; w++) word[32*w+:32] = line_ints[w];
      exp_word.push_back(word);
      exp_last.push_back(t == FRAME_CYCLES - 1);
      exp_open.push_back(t == 0 && exp_start);
      exp_frame.push_back(frame_serial);
    end

    frame_serial++;
    frames_expected++;
    exp_mfc   = (exp_mfc + 1) % (1 << MFC_W);
    exp_start = 1'b0;
  endfunction

  // STIMULUS AND CHECKS
  tx_packet plan[$];
  tx_packet cur;
  int beat_idx = 0;
  int cycle = 0;
  int checks = 0;
  int errors = 0;
  int words_seen = 0;
  int frame_word = 0;  // line words of the current frame taken so far
  int frames_seen = 0;
  int packets_sent = 0;
  int packets_aborted = 0;
  int short_sent = 0;
  int long_sent = 0;
  int short_seen = 0;
  int long_seen = 0;
  bit last_word_prev = 1'b0;
  bit out_of_reset = 1'b0;
  bit live_prev = 1'b0;
  int live_run = 0;  // cycles since the last reset or disable
  int offers_after_reset = 0;  // beats offered in the first cycle after a reset or disable
  int first_word_cycle = -1;
  int last_word_cycle = -1;
  int first_beat_cycle = -1;
  int latency = -1;
  int last_beat_cycle = -1;
  int tail_latency = -1;  // last beat of a frame to its last line word

  task automatic fail(string msg);
    errors++;
    if (errors <= 8) $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic int first_diff(bit [LANES-1:0] a, bit [LANES-1:0] b);
    for (int l = 0; l < LANES; l++) if (a[l] != b[l]) return l;
    return -1;
  endfunction

  always @(posedge clk) begin
    bit live;
    bit took_beat;
    bit aborted;
    bit [LANES-1:0] want;
    int lane;
    int word_taken;
    int beat_taken;

    cycle++;
    live = rst_n === 1'b1 && tx_en === 1'b1 && cut_clear === 1'b0;
    aborted = 1'b0;
    if (live && !live_prev && out_of_reset && tvalid === 1'b1) offers_after_reset++;
    if (!live && out_of_reset) begin
      checks++;
      if (tready !== 1'b0 || line_valid !== 1'b0) fail("handshake offered in reset or disabled");
    end

    // the first beat after a reset is taken in the third cycle with both inputs high
    live_run = live ? live_run + 1 : 0;
    if (out_of_reset && live_run inside {[1 : 2]}) begin
      checks++;
      if (tready !== 1'b0) fail("payload accepted too early after a reset");
    end
    if (out_of_reset && live_run == 3 && tvalid === 1'b1) begin
      checks++;
      if (tready !== 1'b1) fail("first beat after a reset not taken in the third cycle");
    end
    live_prev = live;

    if (cycle > watchdog) $fatal(1, "watchdog: %0d cycles", cycle);

    // line side
    if (rst_n === 1'b1) out_of_reset = 1'b1;
    if (out_of_reset) begin
      checks++;
      if (ev_frame !== last_word_prev) fail("frame event out of step with the last line word");
      if (ev_short === 1'b1) short_seen++;
      if (ev_long === 1'b1) long_seen++;
    end
    last_word_prev = 1'b0;
    word_taken = -1;

    if (line_valid === 1'b1 && line_ready === 1'b1) begin
      if (exp_word.size() == 0) begin
        fail("line word with none expected");
      end else begin
        want = exp_word.pop_front();
        last_word_prev = exp_last.pop_front();
        checks++;
        if (line_bits !== want) begin
          lane = first_diff(line_bits, want);
          fail($sformatf(
               "frame %0d word %0d differs first at lane %0d", exp_frame[0], frame_word, lane));
        end
        if (await_open) begin
          checks++;
          if (!exp_open[0] || frame_word != 0)
            fail($sformatf(
                 "first word after a cut is word %0d of a frame that opens no stream", frame_word));
          await_open = 1'b0;
          opens_checked++;
        end
        if (dropped_word.size() > 0) begin
          checks++;
          foreach (dropped_word[i]) begin
            if (line_bits === dropped_word[i]) begin
              fail($sformatf("word %0d of a frame abandoned by a cut left on the line", i));
              break;
            end
          end
          if (last_word_prev) dropped_word.delete();
        end
        void'(exp_open.pop_front());
        void'(exp_frame.pop_front());
        word_taken = frame_word;
        frame_word = last_word_prev ? 0 : frame_word + 1;
        if (first_word_cycle < 0) first_word_cycle = cycle;
        if (latency < 0 && first_beat_cycle >= 0) latency = cycle - first_beat_cycle;
        last_word_cycle = cycle;
        words_seen++;
        if (last_word_prev) begin
          frames_seen++;
          tail_latency = cycle - last_beat_cycle;
        end
      end
    end

    // payload side
    took_beat  = tvalid === 1'b1 && tready === 1'b1;
    beat_taken = took_beat ? beat_idx : -1;
    if (took_beat) begin
      if (beat_idx == 0) begin
        expect_frame(cur, int'(status));
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
      end
      beat_idx++;
      if (beat_idx == BEATS_PER_FRAME) last_beat_cycle = cycle;
      if (beat_idx == cur.beats) begin
        packets_sent++;
        if (cur.beats < BEATS_PER_FRAME) short_sent++;
        if (cur.beats > BEATS_PER_FRAME) long_sent++;
        cur = null;
      end
    end

    // reset or disable: the frames in progress are gone and the next one opens a stream
    if (!live) begin
      frames_dropped += exp_word.size() / FRAME_CYCLES + ((exp_word.size() % FRAME_CYCLES) != 0);
      if (exp_word.size() > 0) dropped_word = exp_word;
      exp_word.delete();
      exp_last.delete();
      exp_open.delete();
      exp_frame.delete();
      frame_word = 0;
      exp_mfc = 0;
      exp_start = 1'b1;
      if (cur != null && beat_idx > 0) begin
        cur = null;
        packets_aborted++;
        aborted = 1'b1;
      end
    end

    // next payload beat; a beat offered is held until taken, and a source kept waiting by a
    // reset offers its next beat at once
    if (cur == null && plan.size() > 0) begin
      cur = plan.pop_front();
      beat_idx = 0;
      if (!status_every_cycle) status <= STATUS_W'($urandom);
    end
    if (status_every_cycle) status <= STATUS_W'($urandom);

    if (tvalid === 1'b1 && !took_beat && !aborted) begin
      // hold
    end else if (cur != null && (!live || $urandom_range(99) >= gap_pct)) begin
      tvalid <= 1'b1;
      tdata  <= cur.data[beat_idx];
      tkeep  <= cur.keep(beat_idx);
      tlast  <= beat_idx == cur.beats - 1;
    end else begin
      tvalid <= 1'b0;
      tdata  <= {BEAT_INTS{$urandom}};
      tkeep  <= AXIS_KEEP_W'($urandom);
      tlast  <= 1'($urandom);
    end

    // cut trigger, i_tx_en and the line ready around the fall
    if (cut_armed && cut_start < 0) begin
      if ((cut_trig == TRIG_WORD && word_taken == cut_point) ||
          (cut_trig == TRIG_BEAT && beat_taken == cut_point))
        cut_start = cycle + 1 + cut_delay;
    end
    if (cut_start >= 0) begin
      if (cycle + 1 == cut_start) cut_clear <= 1'b1;
      if (cycle + 1 == cut_start + cut_cycles) begin
        cut_clear <= 1'b0;
        await_open = 1'b1;
      end
    end

    if (cut_start >= 0 && ready_low_first <= ready_low_last &&
        cycle + 1 - cut_start inside {[ready_low_first : ready_low_last]})
      line_ready <= 1'b0;
    else if (cut_start >= 0 && ready_last_high && cycle + 2 == cut_start) line_ready <= 1'b1;
    else line_ready <= $urandom_range(99) >= stall_pct;

    // cut over once i_tx_en is back and the ready window has passed
    if (cut_start >= 0 && cycle + 1 > cut_start + cut_cycles &&
        cycle + 1 > cut_start + ready_low_last) begin
      cut_start = -1;
      cut_armed = 1'b0;
      cuts_done++;
    end
  end

  a_line_known :
  assert property (@(posedge clk) disable iff (!rst_n) line_valid |-> !$isunknown(line_bits))
  else $error("line word has unknown bits");

  // SCENARIO HELPERS
  function automatic void add_packets(int count, int beats = BEATS_PER_FRAME,
                                      int keep_bytes = LAST_KEEP_BYTES);
    tx_packet p;
    for (int i = 0; i < count; i++) begin
      p = new(beats, keep_bytes);
      plan.push_back(p);
    end
  endfunction

  task automatic wait_sent();
    while (plan.size() > 0 || cur != null) @(posedge clk);
  endtask

  task automatic wait_drained();
    wait_sent();
    while (exp_word.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_beat(int packet_beat);
    while (cur == null || beat_idx < packet_beat) @(posedge clk);
  endtask

  task automatic reset_pulse(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic disable_pulse(int cycles);
    tx_en <= 1'b0;
    repeat (cycles) @(posedge clk);
    tx_en <= 1'b1;
  endtask

  // One cut, with a packet queued so that a beat is offered through it. Returns once a line
  // word of the new stream has been checked.
  task automatic cut(trig_e trig, int point, int delay, int cycles, int low_first, int low_last,
                     bit last_high);
    int opened;
    while (plan.size() < 2) add_packets(1);
    opened = opens_checked;
    cut_trig = trig;
    cut_point = point;
    cut_delay = delay;
    cut_cycles = cycles;
    ready_low_first = low_first;
    ready_low_last = low_last;
    ready_last_high = last_high;
    cut_armed = 1'b1;
    while (cut_armed) @(posedge clk);
    while (opens_checked == opened) @(posedge clk);
  endtask

  // Line ready around the fall of i_tx_en, by mode: random, low in the first disabled cycle
  // after a word taken, low from six cycles before (head held and words in flight), low across
  // the fall, a word held and then taken in the last enabled cycle, low after the fall.
  localparam int CUT_MODES = 6;

  task automatic cut_mode(trig_e trig, int point, int mode, int cycles);
    int delay;
    delay = $urandom_range(3);
    case (mode)
      0: cut(trig, point, delay, cycles, 1, 0, 1'b0);
      1: cut(trig, point, delay, cycles, 0, 0, 1'b1);
      2: cut(trig, point, 6 + delay, cycles, -6, 0, 1'b0);
      3: cut(trig, point, 1 + delay, cycles, -1, 2, 1'b0);
      4: cut(trig, point, 3 + delay, cycles, -3, -2, 1'b1);
      default: cut(trig, point, delay, cycles, 0, 3, 1'b0);
    endcase
  endtask

  task automatic wait_next_packet();
    int sent;
    sent = packets_sent;
    while (packets_sent == sent) @(posedge clk);
  endtask

  // SCENARIOS
  initial begin
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "full";
    tbt_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    case (case_name)
      "full": begin
        // continuous input and line: the line must carry a word every cycle
        check_rate = 1'b1;
        add_packets(4);
        wait_drained();
      end
      "gaps": begin
        gap_pct = 30;
        add_packets(4);
        wait_drained();
        gap_pct = 8;
        add_packets(2);
        wait_drained();
      end
      "ready": begin
        // a header waits for line credit while later beats arrive, status moving every cycle
        status_every_cycle = 1'b1;
        stall_pct = 40;
        add_packets(4);
        wait_drained();
        stall_pct = 90;
        add_packets(1);
        wait_drained();
      end
      "random": begin
        gap_pct = 20;
        stall_pct = 25;
        status_every_cycle = 1'b1;
        add_packets(6);
        wait_drained();
      end
      "length": begin
        gap_pct   = 10;
        stall_pct = 10;
        add_packets(1);
        add_packets(1, 100, 17);
        add_packets(1);
        add_packets(1, 250);
        add_packets(1, 1, 128);
        add_packets(1, BEATS_PER_FRAME - 1, 0);
        add_packets(1, BEATS_PER_FRAME + 1, 5);
        add_packets(1);
        wait_drained();
      end
      "txen": begin
        check_lengths = 1'b0;
        gap_pct = 10;
        stall_pct = 10;
        // Each disable finds the next packet queued, so its first beat is offered while the
        // path is disabled and in the first cycle after.
        offers_wanted = 3;
        // disabled with the line idle
        add_packets(2);
        wait_drained();
        add_packets(2);
        disable_pulse(5);
        // disabled after the last beat, with the frame still in the path
        wait_sent();
        add_packets(2);
        disable_pulse(3);
        // disabled for one cycle in mid-packet
        wait_next_packet();
        wait_beat(77);
        add_packets(2);
        disable_pulse(1);
        wait_drained();
      end
      "reset": begin
        // random start state, then resets in mid-frame; a packet is always queued, so a beat
        // is offered through the reset and in the first cycle after it
        offers_wanted = 2;
        check_lengths = 1'b0;
        gap_pct = 15;
        stall_pct = 15;
        add_packets(3);
        while (frames_seen < 1 || words_seen % FRAME_CYCLES < 100) @(posedge clk);
        add_packets(2);
        reset_pulse(3);
        wait_beat(150);
        add_packets(2);
        reset_pulse(1);
        wait_drained();
      end
      "cut": begin
        // i_tx_en cleared after many line words and payload beats of a frame, each point under
        // every mode of the line ready
        int word_points[];
        int beat_points[];
        // verilog_format: off
        word_points = '{0, 1, 2, 5, 6, 7, 8, 9, 15, 64, 98, 99, 100, 127, 128, 200, 238, 246, 247,
                        248, 250, 254, 255};
        // verilog_format: on
        beat_points = '{0, 1, 2, 3, 5, 8, 100, 236, 237, 238};
        check_lengths = 1'b0;
        watchdog = 120000;
        gap_pct = 10;
        stall_pct = 20;
        add_packets(2);
        foreach (word_points[i]) begin
          for (int mode = 0; mode < CUT_MODES; mode += 2) begin
            cut_mode(TRIG_WORD, word_points[i], (mode + i) % CUT_MODES, 1 + (i + mode) % 4);
          end
        end
        foreach (beat_points[i]) begin
          for (int mode = 0; mode < CUT_MODES; mode++) begin
            cut_mode(TRIG_BEAT, beat_points[i], mode, 1 + (i + mode) % 4);
          end
        end
        offers_wanted = cuts_done;
        wait_drained();
      end
      default: $fatal(1, "unknown case %s", case_name);
    endcase

    repeat (IDLE_END) @(posedge clk);

    // SUMMARY
    if (exp_word.size() != 0) fail($sformatf("%0d line words never came", exp_word.size()));
    if (frames_seen != frames_expected - frames_dropped) begin
      fail($sformatf("%0d frames out, %0d expected", frames_seen, frames_expected - frames_dropped
           ));
    end
    checks++;
    if (check_lengths) begin
      checks += 2;
      if (short_seen != short_sent)
        fail($sformatf("%0d short events for %0d", short_seen, short_sent));
      if (long_seen != long_sent) fail($sformatf("%0d long events for %0d", long_seen, long_sent));
    end
    if (check_rate) begin
      checks += 2;
      if (last_word_cycle - first_word_cycle + 1 != words_seen) begin
        fail($sformatf(
             "%0d words took %0d cycles", words_seen, last_word_cycle - first_word_cycle + 1));
      end
      if (latency > MAX_LATENCY) fail($sformatf("first word %0d cycles after first beat", latency));
    end
    if (words_seen == 0) fail("no line word checked");
    if (cuts_done > 0) begin
      checks++;
      if (opens_checked != cuts_done)
        fail($sformatf("%0d cuts, %0d first words after them checked", cuts_done, opens_checked));
    end
    checks++;
    if (offers_after_reset != offers_wanted) begin
      fail($sformatf(
           "%0d beats offered right after a reset, %0d planned", offers_after_reset, offers_wanted
           ));
    end

    $display(
        "tx %s: %0d packets (%0d aborted), %0d frames out, %0d dropped, %0d words, %0d checks",
        case_name, packets_sent, packets_aborted, frames_seen, frames_dropped, words_seen, checks);
    $display(
        "tx %s: first word %0d cycles after the first beat, %0d cycles from first to last word",
        case_name, latency, last_word_cycle - first_word_cycle + 1);
    $display("tx %s: %0d beats offered in the first cycle after a reset", case_name,
             offers_after_reset);
    if (cuts_done > 0) $display("tx %s: %0d cuts", case_name, cuts_done);
    $display("tx %s: last word of the last frame %0d cycles after its beat 238", case_name,
             tail_latency);
    if (errors == 0) $display("TEST PASSED %s", case_name);
    else $fatal(1, "TEST FAILED %s: %0d errors", case_name, errors);
    $finish;
  end

endmodule
