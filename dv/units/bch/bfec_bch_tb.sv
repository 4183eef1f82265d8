// Testbench of one staircase component decoder against the reference model.
module bfec_bch_tb;
  import bfec_pkg::*;
  import bfec_gf_pkg::M11;

  import "DPI-C" function longint bfec_sc_syndrome(input byte unsigned bits[SC_N]);
  import "DPI-C" function int bfec_sc_decode(
    input longint syn,
    output int pos[SC_T]
  );

  localparam int unsigned PARITY_FIRST = SC_N - SC_PAR;
  localparam longint WATCHDOG_CYCLES = 400_000;

  // Outcome classes, for the summary and the coverage checks
  localparam int unsigned OUT_FAIL = 0;
  localparam int unsigned OUT_EXACT = 1;  // the injected pattern was found
  localparam int unsigned OUT_OTHER = 2;  // a different pattern of three or fewer

  typedef struct {
    syn_t     syn;
    bch_loc_t expected;
    bit       has_truth;  // error pattern known and of weight three or less
    bch_loc_t truth;
    longint   cycle;
  } item_t;

  // CLOCK, RESET AND DUT
  logic i_clk;
  logic i_rst_n = 1'b0;
  logic i_valid = 1'b0;
  syn_t i_syn = '0;
  logic o_valid;
  bch_loc_t o_loc;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  bfec_bch_dec u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_syn  (i_syn),
      .o_valid(o_valid),
      .o_loc  (o_loc)
  );

  // BOOKKEEPING
  longint cycle;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned resets = 0;
  int unsigned outcomes[3];
  item_t stimulus[$];
  item_t pending[$];
  string test_case;
  int unsigned gap_percent;

  initial cycle = 0;

  // Field tables for building patterns whose locators sum to zero (S1 = 0)
  localparam int unsigned FIELD_ORDER = 2047;
  localparam int unsigned FIELD_POLY = 'h805;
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

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // REFERENCE
  function automatic bch_loc_t model_decode(input syn_t syn);
    bch_loc_t loc;
    int pos[SC_T];
    int found;
    loc   = '0;
    found = bfec_sc_decode(longint'(syn), pos);
    if (found < 0) begin
      loc.fail = 1'b1;
    end else begin
      loc.count = 2'(found);
      for (int k = 0; k < found; k++) loc.pos[k] = SC_POS_W'(pos[k]);
    end
    return loc;
  endfunction

  function automatic item_t item_from_syndrome(input syn_t syn);
    item_t item;
    item.syn = syn;
    item.expected = model_decode(syn);
    item.has_truth = 1'b0;
    item.truth = '0;
    item.cycle = 0;
    return item;
  endfunction

  // Builds the item of an error pattern given by its positions.
  function automatic item_t item_from_errors(input int unsigned positions[$]);
    byte unsigned bits[SC_N];
    int unsigned sorted[$];
    item_t item;
    foreach (bits[p]) bits[p] = 8'd0;
    foreach (positions[k]) bits[positions[k]] = 8'd1;
    item = item_from_syndrome(syn_t'(bfec_sc_syndrome(bits)));
    if (positions.size() <= SC_T) begin
      sorted = positions;
      sorted.sort();
      item.has_truth   = 1'b1;
      item.truth.count = 2'(sorted.size());
      foreach (sorted[k]) item.truth.pos[k] = SC_POS_W'(sorted[k]);
    end
    return item;
  endfunction

  // A position drawn from the whole code, its ends or its parity.
  function automatic int unsigned draw_position();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return SC_N - 1;
      2: return $urandom_range(SC_N - 1, PARITY_FIRST);
      3: return $urandom_range(SC_N / 2, SC_N / 2 - 1);
      default: return $urandom_range(SC_N - 1);
    endcase
  endfunction

  function automatic item_t random_pattern(input int unsigned weight);
    int unsigned positions[$];
    int unsigned p;
    while (positions.size() < weight) begin
      p = draw_position();
      if (!(p inside {positions})) positions.push_back(p);
    end
    return item_from_errors(positions);
  endfunction

  // Three distinct positions whose locators alpha^(1023-p) sum to zero.
  function automatic item_t zero_sum_pattern();
    int unsigned positions[$];
    int unsigned p0;
    int unsigned p1;
    logic [M11-1:0] sum;
    forever begin
      p0  = $urandom_range(SC_N - 1);
      p1  = $urandom_range(SC_N - 1);
      sum = M11'(field_exp[SC_N-1-p0] ^ field_exp[SC_N-1-p1]);
      if (p0 != p1 && field_log[sum] <= SC_N - 1) begin
        positions = '{p0, p1, SC_N - 1 - field_log[sum]};
        return item_from_errors(positions);
      end
    end
  endfunction

  // STIMULUS
  task automatic build_correctable();
    int unsigned positions[$];
    stimulus.push_back(item_from_errors(positions));
    for (int unsigned p = 0; p < SC_N; p++) begin
      positions = '{p};
      stimulus.push_back(item_from_errors(positions));
    end
    for (int unsigned p = PARITY_FIRST; p < SC_N; p++) begin
      positions = '{0, p};
      stimulus.push_back(item_from_errors(positions));
      positions = '{p, SC_N - 1 - (p - PARITY_FIRST)};
      if (positions[0] != positions[1]) stimulus.push_back(item_from_errors(positions));
      positions = '{0, SC_N - 1, p - 1};
      stimulus.push_back(item_from_errors(positions));
    end
    for (int n = 0; n < 3000; n++) begin
      stimulus.push_back(random_pattern($urandom_range(SC_T, 1)));
    end
    for (int n = 0; n < 300; n++) begin
      stimulus.push_back(zero_sum_pattern());
    end
  endtask

  task automatic build_beyond();
    for (int n = 0; n < 6000; n++) begin
      stimulus.push_back(random_pattern($urandom_range(6, SC_T + 1)));
    end
  endtask

  // Uniform syndromes, plus edited single-error syndromes that hit each singular branch.
  task automatic build_random();
    syn_t  syn;
    item_t single;
    for (int n = 0; n < 4000; n++) begin
      syn = syn_t'({$urandom(), $urandom()});
      stimulus.push_back(item_from_syndrome(syn));
    end
    for (int n = 0; n < 1000; n++) begin
      single = random_pattern(1);
      syn = single.syn;
      case (n % 5)
        0: syn[3*M11-1:2*M11] = M11'($urandom());  // D = 0, E random
        1: syn[2*M11-1:M11] = M11'($urandom());  // E = 0, D random
        2: syn[M11-1:0] = '0;  // S1 = 0
        3: syn[2*M11-1:0] = '0;  // S5 alone
        default: syn[M11-1:0] = M11'($urandom());  // S3 and S5 of another locator
      endcase
      stimulus.push_back(item_from_syndrome(syn));
    end
  endtask

  task automatic build_flow();
    for (int n = 0; n < 3000; n++) begin
      stimulus.push_back(random_pattern($urandom_range(5)));
    end
  endtask

  // CHECKS
  task automatic compare(input string what, input bch_loc_t got, input bch_loc_t want,
                         input item_t item);
    checks++;
    if (got !== want) begin
      errors++;
      $error(
          "%s mismatch: syn %h issued at %0d, got fail %0b count %0d pos %0d %0d %0d, want fail %0b count %0d pos %0d %0d %0d",
          what, item.syn, item.cycle, got.fail, got.count, got.pos[0], got.pos[1], got.pos[2],
          want.fail, want.count, want.pos[0], want.pos[1], want.pos[2]);
    end
  endtask

  // Checks the output seen after the clock edge that ended cycle `cycle`.
  task automatic monitor();
    item_t item;
    logic  due;
    due = pending.size() > 0 && pending[0].cycle + longint'(BCH_LOC_LAT) == cycle;
    checks++;
    if (o_valid !== due) begin
      errors++;
      $error("o_valid %b at cycle %0d, expected %b", o_valid, cycle, due);
    end
    if (due) begin
      item = pending.pop_front();
      compare("model", o_loc, item.expected, item);
      if (item.has_truth) begin
        compare("injected", o_loc, item.truth, item);
        if (item.truth !== item.expected) begin
          errors++;
          $error("model disagrees with the injected pattern, syn %h", item.syn);
        end
      end
      if (o_loc.fail) outcomes[OUT_FAIL]++;
      else if (item.has_truth && o_loc == item.truth) outcomes[OUT_EXACT]++;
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
    repeat (length) step();
    i_rst_n = 1'b1;
  endtask

  // Drives the stimulus with random gaps and, in the flow case, resets in mid-traffic.
  task automatic drive(input bit with_resets);
    item_t item;
    int unsigned burst;
    burst = 1;
    while (stimulus.size() > 0) begin
      // the first valid after a reset comes in the first cycle out of it
      if (with_resets && $urandom_range(499) == 0) begin
        apply_reset($urandom_range(6, 1));
        burst = $urandom_range(40, 1);
      end
      if (burst == 0) begin
        burst = $urandom_range(40, 1);
        while ($urandom_range(
            99
        ) < gap_percent) begin
          i_valid = 1'b0;
          i_syn   = syn_t'({$urandom(), $urandom()});
          step();
        end
      end
      burst--;
      item = stimulus.pop_front();
      item.cycle = cycle;
      i_valid = 1'b1;
      i_syn = item.syn;
      pending.push_back(item);
      step();
    end
    i_valid = 1'b0;
    repeat (BCH_LOC_LAT + 4) step();
  endtask

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "correctable";
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    $display("bfec_bch_tb: case %s, gap %0d%%", test_case, gap_percent);

    case (test_case)
      "correctable": build_correctable();
      "beyond": build_beyond();
      "random": build_random();
      "flow": build_flow();
      default: $fatal(1, "unknown case %s", test_case);
    endcase

    repeat (3) step();
    apply_reset(4);

    drive(test_case == "flow");

    $display("outcomes: fail %0d, injected pattern %0d, other pattern %0d, resets %0d",
             outcomes[OUT_FAIL], outcomes[OUT_EXACT], outcomes[OUT_OTHER], resets);
    if (pending.size() != 0) begin
      errors++;
      $error("%0d results never came out", pending.size());
    end
    if (test_case == "flow") begin
      checks++;
      if (resets < 2) begin
        errors++;
        $error("no reset happened in mid-traffic");
      end
    end
    if (test_case == "beyond" || test_case == "random") begin
      checks++;
      if (outcomes[OUT_FAIL] == 0 || outcomes[OUT_OTHER] == 0) begin
        errors++;
        $error("both failures and miscorrections must occur");
      end
    end
    if (checks == 0) $fatal(1, "nothing was checked");
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
