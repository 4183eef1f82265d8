module tb_ldpc
  import bfec_pkg::*;
#(
    parameter int unsigned CODEWORDS = CW_PER_CYCLE  // reduced-size build of the decoder
);

  localparam int unsigned LATENCY = 25;  // documented decoder latency, cycles
  localparam int unsigned HISTORY = 64;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned MAX_REPORTS = 8;
  localparam real SIGNAL_MEAN = 6.0;  // LLR of a clean bit before noise

  import "DPI-C" function void bfec_ldpc_encode(
    input  byte unsigned info[INNER_K],
    output byte unsigned line[INNER_N]
  );
  import "DPI-C" function void bfec_ldpc_decode(
    input byte llr[INNER_N],
    output byte post[INNER_K],
    output byte unsigned ch_sign[INNER_K],
    output int unsat
  );

  // DUT
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_valid = 1'b0;
  word_tag_t i_tag = '0;
  logic i_eos = 1'b0;
  llr_t [CODEWORDS*INNER_N-1:0] i_llr = '0;
  logic o_valid;
  word_tag_t o_tag;
  logic o_eos;
  ldpc_cw_t [CODEWORDS-1:0] o_cw;

  always #1 i_clk = ~i_clk;

  bfec_ldpc_dec #(
      .CODEWORDS(CODEWORDS)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_tag(i_tag),
      .i_eos(i_eos),
      .i_llr(i_llr),
      .o_valid(o_valid),
      .o_tag(o_tag),
      .o_eos(o_eos),
      .o_cw(o_cw)
  );

  // EXPECTED RESULTS, BY INPUT CYCLE
  logic hist_valid[HISTORY];
  logic hist_eos[HISTORY];
  word_tag_t hist_tag[HISTORY];
  byte hist_post[HISTORY][CODEWORDS][INNER_K];
  byte unsigned hist_sign[HISTORY][CODEWORDS][INNER_K];
  int hist_unsat[HISTORY][CODEWORDS];
  byte unsigned hist_info[HISTORY][CODEWORDS][INNER_K];
  logic hist_coded[HISTORY];

  // STATISTICS
  int unsigned checks;
  int unsigned errors;
  int unsigned words_in;
  int unsigned words_out;
  int unsigned resets;
  int unsigned channel_errors;
  int unsigned decoded_errors;
  int unsigned coded_bits;
  int post_peak;

  string test_case;
  int unsigned words;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s", text);
  endfunction

  // NOISE
  function automatic real uniform();
    return (real'($urandom) + 1.0) / 4294967297.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * 3.14159265358979 * uniform());
  endfunction

  function automatic byte quantize(input real value);
    int rounded;
    rounded = $rtoi(value + ((value < 0.0) ? -0.5 : 0.5));
    if (rounded > 15) rounded = 15;
    if (rounded < -16) rounded = -16;
    return byte'(rounded);
  endfunction

  function automatic byte clean_llr(input byte unsigned code_bit);
    return code_bit[0] ? -8'sd16 : 8'sd15;
  endfunction

  // CODEWORD GENERATORS
  task automatic make_codeword(output byte llr[INNER_N], output byte unsigned info[INNER_K],
                               output bit coded);
    byte unsigned line[INNER_N];
    int unsigned style;
    int unsigned first;
    int unsigned last;
    real sigma;

    coded = 1'b0;
    foreach (info[k]) info[k] = byte'($urandom_range(1));
    bfec_ldpc_encode(info, line);

    case (test_case)
      "random": begin
        // a quarter of the codewords stay near zero, where ties and zero magnitudes are common
        style = $urandom_range(3);
        foreach (llr[p]) begin
          if (style == 0) llr[p] = byte'($urandom_range(4)) - 8'sd2;
          else llr[p] = byte'($urandom_range(31)) - 8'sd16;
        end
      end

      "awgn": begin
        coded = 1'b1;
        sigma = 2.0 + 1.0 * uniform();
        foreach (llr[p]) begin
          llr[p] = quantize((line[p] ? -SIGNAL_MEAN : SIGNAL_MEAN) + sigma * gaussian());
        end
      end

      "sat": begin
        style = $urandom_range(5);
        first = $urandom_range(INNER_N - 1);
        last  = $urandom_range(INNER_N - 1, first);
        foreach (llr[p]) begin
          case (style)
            0: llr[p] = clean_llr(line[p]);
            1: llr[p] = clean_llr(line[p] ^ byte'(p >= first && p <= last));
            2: llr[p] = clean_llr(~line[p]);
            3: llr[p] = clean_llr(byte'($urandom_range(1)));
            4: llr[p] = -8'sd16;
            default: begin
              if (p >= first && p <= last) llr[p] = byte'($urandom_range(2)) - 8'sd1;
              else llr[p] = clean_llr(line[p]);
            end
          endcase
        end
      end

      "zero": foreach (llr[p]) llr[p] = 0;

      default: $fatal(1, "unknown case %s", test_case);
    endcase
  endtask

  task automatic drive_word(input int unsigned slot);
    byte llr[INNER_N];
    byte unsigned info[INNER_K];
    bit coded;

    for (int w = 0; w < CODEWORDS; w++) begin
      make_codeword(llr, info, coded);
      foreach (llr[p]) i_llr[INNER_N*w+p] = llr_t'(llr[p]);
      bfec_ldpc_decode(llr, hist_post[slot][w], hist_sign[slot][w], hist_unsat[slot][w]);
      hist_info[slot][w] = info;
      hist_coded[slot]   = coded;
    end
  endtask

  // OUTPUT CHECK
  task automatic check_output(input int unsigned cycle);
    int unsigned slot;
    slot = (cycle + HISTORY - LATENCY) % HISTORY;

    checks++;
    if (o_valid !== hist_valid[slot] || o_eos !== hist_eos[slot]) begin
      fail($sformatf(
           "cycle %0d: valid %b eos %b, expected %b %b",
           cycle,
           o_valid,
           o_eos,
           hist_valid[slot],
           hist_eos[slot]
           ));
    end
    if (o_valid !== 1'b1 || hist_valid[slot] !== 1'b1) return;

    words_out++;
    checks++;
    if (o_tag !== hist_tag[slot]) begin
      fail($sformatf("cycle %0d: tag %h, expected %h", cycle, o_tag, hist_tag[slot]));
    end

    for (int w = 0; w < CODEWORDS; w++) begin
      int unsigned post_bad;
      int unsigned sign_bad;
      int magnitude;
      post_bad = 0;
      sign_bad = 0;
      for (int k = 0; k < INNER_K; k++) begin
        if (o_cw[w].post[k] !== post_t'(hist_post[slot][w][k])) post_bad++;
        magnitude = int'(o_cw[w].post[k]);
        if (magnitude < 0) magnitude = -magnitude;
        if (magnitude > post_peak) post_peak = magnitude;
        if (o_cw[w].ch_sign[k] !== hist_sign[slot][w][k][0]) sign_bad++;
        if (hist_coded[slot]) begin
          channel_errors += int'(hist_sign[slot][w][k][0] != hist_info[slot][w][k][0]);
          decoded_errors += int'(o_cw[w].post[k][POST_W-1] != hist_info[slot][w][k][0]);
          coded_bits++;
        end
      end
      checks += 3;
      if (post_bad != 0)
        fail($sformatf("cycle %0d codeword %0d: %0d posteriors differ", cycle, w, post_bad));
      if (sign_bad != 0)
        fail($sformatf("cycle %0d codeword %0d: %0d channel signs differ", cycle, w, sign_bad));
      if (o_cw[w].unsat !== UNSAT_W'(hist_unsat[slot][w])) begin
        fail($sformatf(
             "cycle %0d codeword %0d: unsat %0d, expected %0d",
             cycle,
             w,
             o_cw[w].unsat,
             hist_unsat[slot][w]
             ));
      end
    end
  endtask

  // STIMULUS
  int unsigned segment_left;
  int unsigned gap_percent;
  int unsigned reset_at;
  int unsigned reset_left;
  logic [WORD_IDX_W-1:0] word_index;

  task automatic next_segment();
    if ($urandom_range(1)) begin
      segment_left = $urandom_range(40, 10);
      gap_percent  = 0;
    end else begin
      segment_left = $urandom_range(20, 5);
      gap_percent  = $urandom_range(70, 20);
    end
  endtask

  initial begin
    int unsigned cycle;
    int unsigned slot;
    int unsigned drained;
    int unsigned start_time;
    bit word_now;
    bit force_word;

    if (!$value$plusargs("case=%s", test_case)) test_case = "random";
    if (!$value$plusargs("words=%d", words)) words = 400;
    reset_at = $urandom_range(words / 2, words / 4);
    reset_left = 0;
    word_index = '0;
    segment_left = 0;
    force_word = 1'b0;
    for (int h = 0; h < HISTORY; h++) begin
      hist_valid[h] = 1'b0;
      hist_eos[h]   = 1'b0;
    end

    $display("ldpc bench: case %s, %0d words", test_case, words);
    start_time = $time;
    cycle = 0;
    drained = 0;

    while (drained < LATENCY + 4) begin
      @(negedge i_clk);
      if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
      if (cycle > 0) check_output(cycle);
      slot = cycle % HISTORY;

      // reset once in mid-traffic, then a word in the first cycle after it
      if (cycle < 3) begin
        i_rst_n = 1'b0;
      end else if (words_in == reset_at && reset_left == 0 && resets == 0) begin
        reset_left = $urandom_range(3, 1);
        resets++;
        i_rst_n = 1'b0;
      end else if (reset_left > 0) begin
        reset_left--;
        i_rst_n = (reset_left == 0);
        force_word = (reset_left == 0);
      end else begin
        i_rst_n = 1'b1;
      end

      if (segment_left == 0) next_segment();
      segment_left--;
      word_now = (words_in < words) && (force_word || $urandom_range(99) >= gap_percent);
      force_word = 1'b0;

      i_valid = word_now;
      i_eos = ($urandom_range(49) == 0);
      if (word_now) begin
        i_tag.word = word_index;
        i_tag.sof  = (word_index == '0);
        i_tag.sos  = $urandom_range(1);
        word_index++;
        drive_word(slot);
        words_in++;
      end else begin
        i_tag = 'x;
        i_llr = 'x;
      end

      if (!i_rst_n) begin
        for (int h = 0; h < HISTORY; h++) begin
          hist_valid[h] = 1'b0;
          hist_eos[h]   = 1'b0;
        end
      end else begin
        hist_valid[slot] = i_valid;
        hist_eos[slot]   = i_eos;
        hist_tag[slot]   = i_tag;
      end

      if (words_in >= words) drained++;
      cycle++;
    end

    $display("words in %0d, words out %0d, resets %0d, cycles %0d, checks %0d, peak |post| %0d",
             words_in, words_out, resets, cycle, checks, post_peak);
    if (coded_bits > 0) begin
      $display("coded bits %0d: channel errors %0d, errors after decoding %0d", coded_bits,
               channel_errors, decoded_errors);
    end
    if (words_out == 0) fail("no word was checked");
    if (errors == 0) $display("TEST PASSED: %0d checks", checks);
    else $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
