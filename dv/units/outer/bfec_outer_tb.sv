// Testbench of the outer decoder on encoded blocks against the reference model.
module bfec_outer_tb;
  import bfec_pkg::*;
  import bfec_gf_pkg::GEN_OUTER;

  import "DPI-C" function void bfec_outer_syndromes(
    input byte unsigned bits[OUTER_N],
    output int syn[OUTER_T]
  );
  import "DPI-C" function int bfec_outer_decode(
    input  int syn[OUTER_T],
    output int pos[OUTER_T]
  );

  localparam int unsigned LATENCY = 47;  // last row pair of a codeword to its result
  localparam int unsigned PAIRS = ROWS / ROWS_PER_CYCLE;
  localparam int unsigned PAIRS_PER_CW = OUTER_ROWS / ROWS_PER_CYCLE;
  localparam int unsigned PARITY_FIRST = OUTER_N - OUTER_PAR;
  localparam longint WATCHDOG_CYCLES = 400_000;

  localparam int unsigned OUT_FAIL = 0;
  localparam int unsigned OUT_EXACT = 1;  // the injected pattern was found
  localparam int unsigned OUT_OTHER = 2;  // a different pattern of four or fewer

  typedef struct {
    outer_res_t expected;
    bit has_truth;
    outer_res_t truth;
    longint cycle;
  } item_t;

  // CLOCK, RESET AND DUT
  logic i_clk;
  logic i_rst_n = 1'b0;
  logic i_valid = 1'b0;
  drain_t i_drain = '0;
  logic o_res_valid;
  outer_res_t o_res;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  bfec_outer_dec u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_drain(i_drain),
      .o_res_valid(o_res_valid),
      .o_res(o_res)
  );

  // BOOKKEEPING
  longint cycle;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned resets = 0;
  int unsigned outcomes[3];
  item_t pending[$];
  string test_case;
  string pattern_path;
  int unsigned blocks;
  int unsigned gap_percent;

  // Patterns of case long-locator, read from the case file. Each has more than four errors and
  // leaves the solver's register length above four: S1 = S3 = 0 with S5 != 0, or a length of 2
  // or less through step 5 that step 7 raises. No pattern of four errors or fewer has such a
  // syndrome (with S1 = S3 = 0 it would be a nonzero word of weight below 5 in the double-error
  // correcting code, and otherwise a shorter register would generate S1..S8), so every one of
  // them is uncorrectable.
  string pattern_kind[$];
  int unsigned pattern_length[$];
  int unsigned pattern_first[$];
  int unsigned pattern_bits[$];
  int unsigned patterns_used = 0;
  int unsigned length_due[$];  // register length expected of each codeword, in order

  byte unsigned block[ROWS*COLS];
  byte unsigned codeword[OUTER_N];
  item_t block_items[OUTER_CW];
  int unsigned block_lengths[OUTER_CW];

  // Field tables for building patterns whose locators sum to zero (S1 = 0)
  localparam int unsigned FIELD_ORDER = 16383;
  localparam int unsigned FIELD_POLY = 'h4443;
  int unsigned field_exp[  FIELD_ORDER];
  int unsigned field_log[FIELD_ORDER+1];

  initial begin
    int unsigned x;
    x = 1;
    for (int unsigned e = 0; e < FIELD_ORDER; e++) begin
      field_exp[e] = x;
      field_log[x] = e;
      x = x << 1;
      if (x > FIELD_ORDER) x ^= FIELD_POLY;
    end
  end

  initial cycle = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // BLOCKS AND ERRORS
  function automatic int unsigned block_index(input int unsigned cw, input int unsigned bit_index);
    return COLS * (OUTER_ROWS * cw + bit_index / INFO_COLS) + bit_index % INFO_COLS;
  endfunction

  function automatic int unsigned draw_bit();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return OUTER_N - 1;
      2: return $urandom_range(OUTER_N - 1, PARITY_FIRST);
      3: return $urandom_range(HDR_BITS - 1);
      4: return $urandom_range(2 * INFO_COLS - 1);  // first row pair
      default: return $urandom_range(OUTER_N - 1);
    endcase
  endfunction

  function automatic int unsigned draw_weight();
    case (test_case)
      "correctable", "long-locator": return $urandom_range(OUTER_T);
      "beyond": return $urandom_range(2 * OUTER_T, OUTER_T + 1);
      "dense": return $urandom_range(3) == 0 ? $urandom_range(2 * OUTER_T, OUTER_T + 1) : OUTER_N;
      default: return $urandom_range(2 * OUTER_T);
    endcase
  endfunction

  // Three or four distinct bits whose locators alpha^(15327-i) sum to zero.
  function automatic void zero_sum_pattern(input int unsigned weight,
                                           ref int unsigned positions[$]);
    int unsigned sum;
    int unsigned last;
    forever begin
      positions.delete();
      sum = 0;
      while (positions.size() < weight - 1) begin
        last = $urandom_range(OUTER_N - 1);
        if (!(last inside {positions})) begin
          positions.push_back(last);
          sum ^= field_exp[OUTER_N-1-last];
        end
      end
      if (sum != 0 && field_log[sum] <= OUTER_N - 1) begin
        last = OUTER_N - 1 - field_log[sum];
        if (!(last inside {positions})) begin
          positions.push_back(last);
          return;
        end
      end
    end
  endfunction

  // Systematic encoder: the parity is x^56 info(x) mod GEN_OUTER, and bit i carries x^(15327-i).
  task automatic encode_codeword();
    logic [OUTER_PAR-1:0] rem;
    logic feedback;
    rem = '0;
    for (int unsigned i = 0; i < PARITY_FIRST; i++) begin
      codeword[i] = 8'($urandom_range(1));
      feedback = codeword[i][0] ^ rem[OUTER_PAR-1];
      rem = rem << 1;
      if (feedback) rem ^= GEN_OUTER[OUTER_PAR-1:0];
    end
    for (int unsigned k = 0; k < OUTER_PAR; k++) codeword[OUTER_N-1-k] = 8'(rem[k]);
  endtask

  task automatic read_patterns(input string path);
    int fd;
    int count;
    int length;
    int weight;
    int bit_index;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "%d", count) != 1 || count <= 0) $fatal(1, "%s: no pattern count", path);
    for (int n = 0; n < count; n++) begin
      if ($fscanf(fd, "%s %d %d", kind, length, weight) != 3) $fatal(1, "%s: pattern %0d cut", path, n);
      pattern_kind.push_back(kind);
      pattern_length.push_back(length);
      pattern_first.push_back(pattern_bits.size());
      for (int k = 0; k < weight; k++) begin
        if ($fscanf(fd, "%d", bit_index) != 1 || bit_index < 0 || bit_index >= OUTER_N) begin
          $fatal(1, "%s: bad bit in pattern %0d", path, n);
        end
        pattern_bits.push_back(bit_index);
      end
    end
    pattern_first.push_back(pattern_bits.size());
    $fclose(fd);
  endtask

  // Encodes one block, corrupts every codeword and records what the model makes of it.
  task automatic build_block();
    int unsigned weight;
    int unsigned positions[$];
    int unsigned p;
    int syn[OUTER_T];
    int pos[OUTER_T];
    int found;
    int unsigned length;
    int unsigned pattern;
    item_t item;

    // Columns past the information region are random and must not matter.
    foreach (block[n]) block[n] = 8'($urandom_range(1));

    for (int unsigned cw = 0; cw < OUTER_CW; cw++) begin
      encode_codeword();
      checks++;
      bfec_outer_syndromes(codeword, syn);
      if (syn[0] != 0 || syn[1] != 0 || syn[2] != 0 || syn[3] != 0) begin
        errors++;
        $error("the model gives a nonzero syndrome for a clean codeword");
      end
      for (int unsigned i = 0; i < OUTER_N; i++) block[block_index(cw, i)] = codeword[i];

      weight = draw_weight();
      length = weight;
      positions.delete();
      pattern = 0;
      if (test_case == "long-locator" && cw % 2 == 0) begin
        pattern = patterns_used % pattern_kind.size();
        patterns_used++;
        for (int unsigned k = pattern_first[pattern]; k < pattern_first[pattern+1]; k++) begin
          block[block_index(cw, pattern_bits[k])] ^= 8'd1;
        end
        weight = pattern_first[pattern+1] - pattern_first[pattern];
        length = pattern_length[pattern];
      end else if (weight == OUTER_N) begin
        // about half the bits flipped, an essentially random syndrome
        for (int unsigned i = 0; i < OUTER_N; i++)
        block[block_index(cw, i)] ^= 8'($urandom_range(1));
      end else if (test_case == "correctable" && weight >= 3 && $urandom_range(2) == 0) begin
        zero_sum_pattern(weight, positions);
        foreach (positions[k]) block[block_index(cw, positions[k])] ^= 8'd1;
      end else begin
        while (positions.size() < weight) begin
          p = draw_bit();
          if (!(p inside {positions})) positions.push_back(p);
        end
        foreach (positions[k]) block[block_index(cw, positions[k])] ^= 8'd1;
      end

      for (int unsigned i = 0; i < OUTER_N; i++) codeword[i] = block[block_index(cw, i)];
      bfec_outer_syndromes(codeword, syn);
      found = bfec_outer_decode(syn, pos);

      item.expected = '0;
      item.expected.cw = 4'(cw);
      if (found < 0) begin
        item.expected.fail = 1'b1;
      end else begin
        item.expected.count = 3'(found);
        for (int k = 0; k < found; k++) item.expected.pos[k] = OUTER_POS_W'(pos[k]);
      end
      item.truth = '0;
      item.truth.cw = 4'(cw);
      item.has_truth = weight <= OUTER_T;
      if (item.has_truth) begin
        positions.sort();
        item.truth.count = 3'(weight);
        foreach (positions[k]) item.truth.pos[k] = OUTER_POS_W'(positions[k]);
      end
      item.cycle = 0;
      block_items[cw] = item;
      block_lengths[cw] = length;

      // The case file and the model must agree that a long locator is uncorrectable.
      if (test_case == "long-locator" && cw % 2 == 0) begin
        checks++;
        if (!item.expected.fail) begin
          errors++;
          $error("the model decodes pattern %0d (%s), which galois fails", pattern,
                 pattern_kind[pattern]);
        end
        if (pattern_kind[pattern] == "s1s3") begin
          checks++;
          if (syn[0] != 0 || syn[1] != 0 || syn[2] == 0) begin
            errors++;
            $error("pattern %0d does not give S1 = S3 = 0 and S5 != 0 in the model", pattern);
          end
        end
      end
    end
  endtask

  // CHECKS
  task automatic compare(input string what, input outer_res_t got, input outer_res_t want,
                         input item_t item);
    checks++;
    if (got !== want) begin
      errors++;
      $error(
          "%s mismatch, codeword %0d issued at %0d: got fail %0b count %0d pos %0d %0d %0d %0d, want fail %0b count %0d pos %0d %0d %0d %0d",
          what, want.cw, item.cycle, got.fail, got.count, got.pos[0], got.pos[1], got.pos[2],
          got.pos[3], want.fail, want.count, want.pos[0], want.pos[1], want.pos[2], want.pos[3]);
    end
  endtask

  task automatic monitor();
    item_t item;
    logic  due;
    int unsigned length;
    if (test_case == "long-locator" && u_dut.loc_valid === 1'b1) begin
      checks++;
      if (length_due.size() == 0) begin
        errors++;
        $error("locator at cycle %0d with no codeword due", cycle);
      end else begin
        length = length_due.pop_front();
        if (u_dut.loc.deg !== 3'(length)) begin
          errors++;
          $error("register length %0d at cycle %0d, expected %0d", u_dut.loc.deg, cycle, length);
        end
      end
    end
    due = pending.size() > 0 && pending[0].cycle + longint'(LATENCY) == cycle;
    checks++;
    if (o_res_valid !== due) begin
      errors++;
      $error("o_res_valid %b at cycle %0d, expected %b", o_res_valid, cycle, due);
    end
    if (due) begin
      item = pending.pop_front();
      compare("model", o_res, item.expected, item);
      if (item.has_truth) begin
        compare("injected", o_res, item.truth, item);
        if (item.truth !== item.expected) begin
          errors++;
          $error("model disagrees with the injected pattern in codeword %0d", item.truth.cw);
        end
      end
      if (o_res.fail) outcomes[OUT_FAIL]++;
      else if (item.has_truth && o_res == item.truth) outcomes[OUT_EXACT]++;
      else outcomes[OUT_OTHER]++;
    end
  endtask

  task automatic step();
    @(negedge i_clk);
    monitor();
  endtask

  task automatic apply_reset(input int unsigned length);
    i_rst_n = 1'b0;
    i_valid = 1'b0;
    resets++;
    pending.delete();
    length_due.delete();
    repeat (length) step();
    i_rst_n = 1'b1;
  endtask

  // Drains one block at two rows a cycle. A reset in mid-block drops the rest of it.
  task automatic drain_block(input bit with_reset);
    int unsigned reset_pair;
    item_t item;
    reset_pair = with_reset ? $urandom_range(PAIRS - 1, 1) : PAIRS;
    for (int unsigned p = 0; p < PAIRS; p++) begin
      if (p == reset_pair) begin
        apply_reset($urandom_range(5, 1));
        return;
      end
      while ($urandom_range(
          99
      ) < gap_percent) begin
        i_valid = 1'b0;
        i_drain = drain_t'({$urandom(), $urandom(), $urandom()});
        step();
      end
      i_valid = 1'b1;
      i_drain.sob = p == 0;
      i_drain.eob = p == PAIRS - 1;
      i_drain.chk_skip = 1'($urandom());
      i_drain.pair = (ROW_W - 1)'(p);
      for (int k = 0; k < ROWS_PER_CYCLE; k++) begin
        for (int c = 0; c < COLS; c++) begin
          i_drain.row[k][c] = block[COLS*(ROWS_PER_CYCLE*p+k)+c][0];
        end
        i_drain.syn[k] = SYN_W'({$urandom(), $urandom()});
      end
      if (p % PAIRS_PER_CW == PAIRS_PER_CW - 1) begin
        item = block_items[p/PAIRS_PER_CW];
        item.cycle = cycle;
        pending.push_back(item);
        length_due.push_back(block_lengths[p/PAIRS_PER_CW]);
      end
      step();
    end
  endtask

  initial begin
    bit short;
    if (!$value$plusargs("case=%s", test_case)) test_case = "correctable";
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 8;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    $display("bfec_outer_tb: case %s, %0d blocks, gap %0d%%", test_case, blocks, gap_percent);
    if (!(test_case inside {"correctable", "beyond", "dense", "flow", "long-locator"})) begin
      $fatal(1, "unknown case %s", test_case);
    end
    if (test_case == "long-locator") begin
      if (!$value$plusargs("patterns=%s", pattern_path)) begin
        pattern_path = "dv/tests/cases/outer_long_locator.txt";
      end
      read_patterns(pattern_path);
    end

    repeat (3) step();
    apply_reset(4);

    // Blocks follow each other with no idle cycle unless gaps are asked for.
    for (int b = 0; b < blocks; b++) begin
      build_block();
      drain_block(test_case == "flow" && b % 5 == 3);
    end
    i_valid = 1'b0;
    repeat (LATENCY + 4) step();

    $display("outcomes: fail %0d, injected pattern %0d, other pattern %0d, resets %0d",
             outcomes[OUT_FAIL], outcomes[OUT_EXACT], outcomes[OUT_OTHER], resets);
    if (pending.size() != 0) begin
      errors++;
      $error("%0d results never came out", pending.size());
    end
    checks++;
    case (test_case)
      "correctable": short = outcomes[OUT_EXACT] == 0 || outcomes[OUT_FAIL] != 0;
      "beyond", "dense": short = outcomes[OUT_FAIL] == 0 || outcomes[OUT_OTHER] == 0;
      "long-locator": begin
        short = patterns_used < pattern_kind.size() || outcomes[OUT_FAIL] != patterns_used ||
            outcomes[OUT_OTHER] != 0 || length_due.size() != 0;
      end
      default: short = resets < 2;
    endcase
    if (short) begin
      errors++;
      $error("the outcomes do not cover what case %s needs", test_case);
    end
    if (checks == 0) $fatal(1, "nothing was checked");
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
