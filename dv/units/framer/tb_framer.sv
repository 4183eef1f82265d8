// Framer testbench, checked slot by slot against the reference framer in C.
module tb_framer;
  import bfec_pkg::*;

  localparam longint LATENCY = 8;  // input valid to output valid, in cycles
  localparam int WORD_BITS = LANES * LLR_W;
  localparam longint WATCHDOG = 64'd4_000_000;

  import "DPI-C" function int fm_begin(
    input string test,
    input int seed
  );
  import "DPI-C" function int fm_run_start(
    input  int index,
    output int thresh,
    output int n_lock,
    output int n_loss
  );
  import "DPI-C" function int fm_cycle(
    output int valid,
    output bit [WORD_BITS-1:0] llr
  );
  import "DPI-C" function int fm_expect(
    output int rel,
    output int sof,
    output int sos,
    output int word,
    output int locked,
    output int inverted,
    output int ev_lock,
    output int ev_loss,
    output int ev_slip,
    output bit [WORD_BITS-1:0] llr
  );
  import "DPI-C" function int fm_run_end();
  import "DPI-C" function int fm_errors();
  import "DPI-C" function int fm_checks();

  // DESIGN
  logic                  clk;
  logic                  rst_n;
  rx_cfg_t               cfg;
  logic                  in_valid;
  llr_t      [LANES-1:0] in_llr;
  logic                  out_valid;
  word_tag_t             out_tag;
  logic                  out_eos;
  llr_t      [LANES-1:0] out_llr;
  logic                  out_locked;
  logic                  out_inverted;
  logic                  out_ev_lock;
  logic                  out_ev_loss;
  logic                  out_ev_slip;

  bfec_framer dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cfg(cfg),
      .i_valid(in_valid),
      .i_llr(in_llr),
      .o_valid(out_valid),
      .o_tag(out_tag),
      .o_eos(out_eos),
      .o_llr(out_llr),
      .o_locked(out_locked),
      .o_inverted(out_inverted),
      .o_ev_lock(out_ev_lock),
      .o_ev_loss(out_ev_loss),
      .o_ev_slip(out_ev_slip)
  );

  // Lock hysteresis properties, the ones proved on the state machine alone
  bind bfec_framer_lock bfec_framer_lock_props #(
      .FRAME_WORDS(FRAME_WORDS),
      .OFFSET_W(OFFSET_W)
  ) u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_n_lock(i_n_lock),
      .i_n_loss(i_n_loss),
      .i_valid(i_valid),
      .i_hunt_hit(i_hunt_hit),
      .i_hunt_inv(i_hunt_inv),
      .i_hunt_offset(i_hunt_offset),
      .i_check_norm(i_check_norm),
      .i_check_inv(i_check_inv),
      .i_fail_norm(i_fail_norm),
      .i_fail_inv(i_fail_inv),
      .i_offset(o_offset),
      .i_out_valid(o_valid),
      .i_locked(o_locked),
      .i_inverted(o_inverted),
      .i_ev_lock(o_ev_lock),
      .i_ev_loss(o_ev_loss),
      .i_ev_slip(o_ev_slip),
      .i_state(state_r),
      .i_word(word_r),
      .i_count(count_r)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CHECKS
  int errors = 0;
  int slot_checks = 0;
  int words_checked = 0;
  longint cycle;
  longint slots[$];
  logic last_locked;
  logic last_inverted;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, what);
  endtask

  // Compare the outputs of this cycle with the next expected pair, or with an idle cycle.
  task automatic check_outputs();
    int rel, sof, sos, word, locked, inverted, ev_lock, ev_loss, ev_slip;
    bit [WORD_BITS-1:0] llr;
    if (slots.size() > 0 && slots[0] == cycle) begin
      void'(slots.pop_front());
      if (fm_expect(
              rel, sof, sos, word, locked, inverted, ev_lock, ev_loss, ev_slip, llr
          ) == 0) begin
        fail("no expectation for an output slot");
        return;
      end
      slot_checks++;
      if (out_valid !== rel[0]) fail($sformatf("o_valid %b, expected %0d", out_valid, rel));
      if (rel != 0) begin
        words_checked++;
        if (out_tag.sof !== sof[0] || out_tag.sos !== sos[0] || out_tag.word !== word[7:0])
          fail($sformatf(
               "o_tag sof %b sos %b word %0d, expected %0d %0d %0d",
               out_tag.sof,
               out_tag.sos,
               out_tag.word,
               sof,
               sos,
               word
               ));
        if (out_llr !== llr) fail($sformatf("o_llr differs in word %0d", word));
      end
      if (out_locked !== locked[0])
        fail($sformatf("o_locked %b, expected %0d", out_locked, locked));
      if (out_inverted !== inverted[0])
        fail($sformatf("o_inverted %b, expected %0d", out_inverted, inverted));
      if (out_ev_lock !== ev_lock[0])
        fail($sformatf("o_ev_lock %b, expected %0d", out_ev_lock, ev_lock));
      if (out_ev_loss !== ev_loss[0])
        fail($sformatf("o_ev_loss %b, expected %0d", out_ev_loss, ev_loss));
      if (out_eos !== ev_loss[0]) fail($sformatf("o_eos %b, expected %0d", out_eos, ev_loss));
      if (out_ev_slip !== ev_slip[0])
        fail($sformatf("o_ev_slip %b, expected %0d", out_ev_slip, ev_slip));
      last_locked   = locked[0];
      last_inverted = inverted[0];
    end else begin
      if (out_valid !== 1'b0 || out_eos !== 1'b0 || out_ev_lock !== 1'b0 || out_ev_loss !== 1'b0 ||
          out_ev_slip !== 1'b0)
        fail("output activity outside a slot");
      if (out_locked !== last_locked || out_inverted !== last_inverted)
        fail("o_locked or o_inverted changed outside a slot");
    end
  endtask

  // STIMULUS
  string test;
  int seed;
  int runs;
  int thresh, n_lock, n_loss;
  int valid;
  bit [WORD_BITS-1:0] word_bits;

  initial begin
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "lock";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rst_n = 1'b0;
    cfg = RX_CFG_DEF;
    in_valid = 1'b0;
    in_llr = '0;

    runs = fm_begin(test, seed);
    if (runs == 0) $fatal(1, "no runs for test %s", test);

    for (int r = 0; r < runs; r++) begin
      void'(fm_run_start(r, thresh, n_lock, n_loss));

      // reset in mid traffic, with the inputs moving
      // The configuration is unknown in reset, because the copies must not need a reset value.
      @(negedge clk);
      rst_n = 1'b0;
      cfg   = 'x;
      slots.delete();
      repeat (3 + r % 3) begin
        in_valid = 1'($urandom);
        for (int w = 0; w < WORD_BITS / 32; w++) in_llr[w*32/LLR_W+:7] = 35'($urandom);
        @(negedge clk);
        if (out_valid !== 1'b0 && cycle > 2) fail("o_valid set in reset");
        if ({out_eos, out_ev_lock, out_ev_loss, out_ev_slip, out_locked} !== '0 && cycle > 2)
          fail("end of stream, an event or the lock flag set in reset");
      end
      cfg.fr_thresh = FR_THRESH_W'(thresh);
      cfg.n_lock = FR_COUNT_W'(n_lock);
      cfg.n_loss = FR_COUNT_W'(n_loss);
      rst_n = 1'b1;
      last_locked = 1'b0;
      last_inverted = 1'b0;

      // the first word may arrive in the first cycle after reset
      forever begin
        int more;
        if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
        more = fm_cycle(valid, word_bits);
        in_valid = valid[0];
        in_llr = word_bits;
        if (!valid[0]) in_llr = 'x;  // a gap carries no word, and none of it may be used
        if ((more & 2) != 0) slots.push_back(cycle + LATENCY);
        @(negedge clk);
        check_outputs();
        if (more == 0 && slots.size() == 0) break;
      end
      repeat (int'(LATENCY) + 2) begin
        in_valid = 1'b0;
        in_llr = 'x;
        @(negedge clk);
        check_outputs();
      end
      if (fm_run_end() != 0) errors++;
    end

    $display("checked %0d output slots, %0d released words, %0d scenario checks", slot_checks,
             words_checked, fm_checks());
    if (fm_errors() != 0) $error("%0d reference model checks failed", fm_errors());
    if (errors != 0) $error("%0d output checks failed", errors);
    else if (slot_checks == 0 || words_checked == 0) $error("nothing was checked");
    else $display("TEST PASSED: framer %s", test);
    $finish;
  end

endmodule
