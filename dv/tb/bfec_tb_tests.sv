// Top-level test cases: stimulus, impairments and what each one expects.
package bfec_tb_tests_pkg;

  import bfec_pkg::*;
  import bfec_ldpc_pkg::info_index;
  import bfec_ldpc_pkg::info_line;
  import bfec_tb_pkg::*;

  localparam int unsigned ROW_LLRS = 2 * INNER_N;

  localparam longint unsigned FRAME = longint'(LINE_BITS);
  localparam longint unsigned CW = longint'(INNER_N);
  localparam longint unsigned ROW = longint'(ROW_LLRS);
  localparam longint unsigned WORD = longint'(LANES);

  function automatic longint unsigned cw_pos(int unsigned codeword);
    return longint'(codeword) * CW;
  endfunction

  function automatic longint unsigned row_pos(int unsigned row);
    return longint'(row) * ROW;
  endfunction

  // An alignment word at lane 0 on a noise-free zero background. Driven in cycles whose word
  // must be dropped, it would start a hunt ahead of the real stream and delay its lock.
  function automatic llr_word_t decoy_word();
    llr_word_t word;
    foreach (word[lane]) word[lane] = llr_t'(LLR_CLEAN);
    for (int unsigned i = 0; i < AW_W; i++) if (ALIGN_WORD[i]) word[i] = llr_t'(-LLR_CLEAN);
    return word;
  endfunction

  function automatic tb_cfg test_config(string name, int unsigned long_frames);
    tb_cfg cfg;
    tb_rand rng;
    tb_impairment imp;
    cfg = new(name);

    case (name)
      // NORMAL OPERATION
      "noise-free": begin
        cfg.seed   = 101;
        cfg.frames = 12;
      end
      "awgn-1e3": begin
        cfg.seed = 102;
        cfg.frames = 10;
        cfg.pre_ber = 1.0e-3;
      end
      "awgn-5e3": begin
        cfg.seed = 103;
        cfg.frames = 10;
        cfg.pre_ber = 5.0e-3;
      end
      "awgn-1e2": begin
        cfg.seed = 104;
        cfg.frames = 10;
        cfg.pre_ber = 1.0e-2;
        cfg.flags_allowed = 1;
      end
      "awgn-5e2-frames": begin
        // Pre-FEC BER 5e-2 on frames 4 to 8 only, far past what the code corrects, so the outer
        // decoder meets codewords with more than four errors between noise-free frames. The
        // seed is one whose noise takes the solver's register length above four, which only
        // about one uncorrectable codeword in 16,000 does.
        cfg.seed = 1281;
        cfg.frames = 14;
        cfg.pre_ber = 5.0e-2;
        cfg.awgn_first = 4;
        cfg.awgn_last = 8;
        cfg.quiet = 1500;
      end
      "gaps-random": begin
        cfg.seed = 105;
        cfg.frames = 10;
        cfg.pre_ber = 1.0e-3;
        cfg.gap = GAP_RANDOM;
        cfg.gap_permille = 700;
        cfg.ready = READY_RANDOM;
        cfg.ready_permille = 800;
        cfg.watchdog = 12000;
      end

      // THROUGHPUT AND LATENCY
      "full-rate": begin
        cfg.seed = 111;
        cfg.frames = long_frames;
        cfg.pre_ber = 5.0e-3;
        cfg.check_latency = 1;
      end
      "bp-full": begin
        cfg.seed = 112;
        cfg.frames = long_frames;
        cfg.ready = READY_ONE_IN_EIGHT;
        cfg.drops_allowed = 1;
        cfg.drop_earliest = 12;
      end
      "bp-937": begin
        cfg.seed = 113;
        cfg.frames = long_frames;
        cfg.gap = GAP_DUTY;
        cfg.gap_permille = 937;
        cfg.ready = READY_ONE_IN_EIGHT;
      end
      "duty-874": begin
        cfg.seed = 114;
        cfg.frames = 12;
        cfg.pre_ber = 5.0e-3;
        cfg.gap = GAP_DUTY;
        cfg.gap_permille = 874;
        cfg.ready = READY_ONE_IN_EIGHT;
      end
      "pass-budget": begin
        cfg.seed = 115;
        cfg.frames = 16;
        cfg.pre_ber = 1.0e-2;
        cfg.flags_allowed = 1;
        cfg.check_latency = 1;
      end
      "gaps-one-cycle": begin
        // exactly one idle cycle between any two words, garbage on the bus in it
        cfg.seed = 117;
        cfg.frames = 10;
        cfg.pre_ber = 5.0e-3;
        cfg.gap = GAP_DUTY;
        cfg.gap_permille = 500;
        cfg.gap_garbage = 1;
        cfg.quiet = 1500;
      end
      "gaps-edges": begin
        // 100 to 400 idle cycles before the last two words of every frame, the word holding
        // the alignment word and the two after it, garbage on the bus throughout
        cfg.seed = 118;
        cfg.frames = 10;
        cfg.pre_ber = 5.0e-3;
        cfg.gap = GAP_EDGES;
        cfg.gap_garbage = 1;
        cfg.quiet = 1500;
        cfg.start_pos = 37 * LANES + 500;
        cfg.watchdog = 20000;
      end
      "gaps-edges-split": begin
        // as gaps-edges with the alignment word at lane 1100, split over two words
        cfg.seed = 119;
        cfg.frames = 10;
        cfg.pre_ber = 5.0e-3;
        cfg.gap = GAP_EDGES;
        cfg.gap_garbage = 1;
        cfg.quiet = 1500;
        cfg.start_pos = 37 * LANES + 52;
        cfg.watchdog = 20000;
      end
      "gap-invariance": begin
        // Run twice from reset, the second time with bursty gaps; see the testbench.
        cfg.seed = 116;
        cfg.frames = 10;
        cfg.pre_ber = 1.0e-2;
        cfg.flags_allowed = 1;
      end

      // CORNER CASES
      "slip": begin
        cfg.seed   = 121;
        cfg.frames = 16;
        // short slip inside frame 5, slip-back two codewords later
        cfg.add(IMP_SLIP, 5, cw_pos(401) + 100, 700, 1, "slip, slip-back in frame");
        // slip late in frame 8 and slip-back late in frame 9, across an alignment word
        cfg.add(IMP_SLIP, 8, cw_pos(1021) + 50, FRAME + 2 * CW + 46, 1,
                "slip, slip-back across a frame");
        // long slip inside frame 12, too many rows to correct
        cfg.add(IMP_SLIP, 12, 40 * WORD, 80 * WORD, 0, "long slip in frame");
      end
      "burst-rows": begin
        cfg.seed   = 122;
        cfg.frames = 12;
        // a whole codeword inverted, from the middle of row 150 into row 151
        cfg.add(IMP_WRONG_SIGN, 5, cw_pos(301) + 150, CW + 138 + 100, 1, "rows 150-151");
        // the same across an input word boundary, codewords 243 to 245
        cfg.add(IMP_WRONG_SIGN, 8, cw_pos(243) + 20, 2 * CW + 40, 1, "rows 121-122");
      end
      "los-relock": begin
        cfg.seed   = 123;
        cfg.frames = 20;
        cfg.add(IMP_LOS, 5, 100 * WORD, 6 * FRAME, 0, "six frames of loss");
        cfg.watchdog = 12 * 256 + 8000;
      end
      "crossing-decodes": begin
        cfg.seed   = 124;
        cfg.frames = 14;
        // Row 0 of the block gets four unreliable errors, three of which only the column codes
        // of the next set can fix. Column 511 is then corrected by row code (j-1, 0) and column
        // code (j, 511) at the half boundary. Row 5 does the same with payload column 300.
        for (int unsigned f = 5; f <= 8; f += 3) begin
          imp = cfg.add_list(IMP_WEAK_FLIP, f, 1, 1, "row 0, columns 511 260 270 280");
          imp.offsets = '{255, 4, 14, 24};
          imp = cfg.add_list(IMP_WEAK_FLIP, f, 11, 1, "row 5, columns 300 290 310 320");
          imp.offsets = '{44, 34, 54, 64};
        end
      end
      "align-like": begin
        cfg.seed = 125;
        cfg.frames = 10;
        cfg.payload = PAY_ALIGN_LIKE;
        cfg.mfc_first = 'hfff8;
        // The stream starts ahead of the image in frame 0. The hunt refuses it, because the
        // zero bits of the header do not follow it, and locks on frames 1 and 2.
        cfg.start_pos = 10 * LANES + 300;
      end
      "stream-switch", "stream-switch-lock0": begin
        // Sixteen switches, at 1 to 16 valid words from the loss. N_LOCK 0 acts as 1.
        cfg.seed = (name == "stream-switch") ? 128 : 129;
        cfg.fr_thresh = 24;
        cfg.n_lock = (name == "stream-switch") ? 1 : 0;
        cfg.n_loss = 1;
        cfg.set_switches(16, 1);
        cfg.start_set = 1;
        cfg.quiet = 1500;
      end

      "erasure-places": begin
        // Zero runs at every placement, a loss of exactly one input word and a slip with its
        // slip-back inside one codeword. The runs over frames 5 and 8 cover part of their
        // alignment words, one miss each, so lock holds.
        cfg.seed = 126;
        cfg.frames = 10;
        cfg.quiet = 1500;
        cfg.add(IMP_ERASURE, 3, cw_pos(100) + 40, 150, 1, "erasure inside codeword 100");
        cfg.add(IMP_LOS, 4, 180 * WORD, WORD, 1, "loss of input word 180");
        cfg.add(IMP_ERASURE, 4, cw_pos(401) + 200, 200, 1, "erasure over codewords 401 and 402");
        cfg.add(IMP_ERASURE, 5, 40, 300, 1, "erasure from bit 40 of the alignment word");
        cfg.add(IMP_SLIP, 6, cw_pos(300) + 60, 120, 1, "slip, slip-back inside codeword 300");
        cfg.add(IMP_ERASURE, 7, cw_pos(1022) + 100, 2 * CW - 100 + 60, 1,
                "erasure across frames 7 and 8");
      end
      "listed-errors": begin
        // Saturated wrong signs on listed positions, once in the payload and once on three
        // bits of the alignment word, and codeword 0 received weak with two alignment-word
        // bits and one header zero bit flipped. The framer still hits both alignment words.
        cfg.seed = 127;
        cfg.frames = 10;
        cfg.quiet = 1500;
        imp = cfg.add_list(IMP_POSITIONS, 3, 333, 1, "three positions of codeword 333");
        imp.offsets = '{5, 77, 230};
        imp = cfg.add_list(IMP_POSITIONS, 5, 0, 1, "three alignment-word positions");
        imp.offsets = '{3, 60, 100};
        imp = cfg.add_list(IMP_WEAK_FLIP, 7, 0, 1, "weak codeword 0, bits 20 90 200");
        imp.offsets = '{20, 90, 200};
      end

      // DESIGN REVIEW
      "los-midframe": begin
        cfg.seed   = 131;
        cfg.frames = 14;
        cfg.add(IMP_LOS, 4, 200 * WORD, FRAME + FRAME / 2, 0,
                "loss ending in the middle of frame 6");
        cfg.add(IMP_LOS, 10, cw_pos(1016), 8 * CW, 0, "loss over rows 508 to 511");
      end
      "outer-burst": begin
        cfg.seed = 132;
        cfg.frames = 18;
        rng = new(cfg.seed);
        for (int unsigned f = 4; f < 16; f += 3) begin
          int unsigned cw;
          int unsigned rows;
          int unsigned row;
          cw   = rng.below(OUTER_CW);
          rows = rng.range(4, 28);
          row  = OUTER_ROWS * cw + rng.below(OUTER_ROWS - rows);
          if (row == 0) row = 1;
          cfg.add((f % 2 == 0) ? IMP_WRONG_SIGN : IMP_ERASURE, f, row_pos(row) + longint'(rng.below(
                  ROW_LLRS)), longint'(rows) * ROW - ROW, 0, $sformatf("outer codeword %0d", cw));
        end
      end
      "circulant-bursts": begin
        cfg.seed   = 133;
        cfg.frames = 26;
        // Each burst inverts the codeword before c and ends on LLR 288c+32m-1, with c the
        // first (c % 4 == 0) and the last (c % 4 == 3) codeword of an input word.
        for (int unsigned m = 1; m <= 8; m++) begin
          int unsigned frame;
          int unsigned first_cw;
          int unsigned last_cw;
          frame = 2 + 2 * m;
          first_cw = 4 * (8 + 16 * m);
          last_cw = first_cw + 4 * 61 + 3;
          cfg.add(IMP_WRONG_SIGN, frame, cw_pos(first_cw - 1), CW + longint'(32 * m), 1, $sformatf(
                  "ends at 32x%0d of a first codeword", m));
          cfg.add(IMP_WRONG_SIGN, frame, cw_pos(last_cw - 1), CW + longint'(32 * m), 1, $sformatf(
                  "ends at 32x%0d of a last codeword", m));
        end
        // across a frame boundary into codeword 0, and a slip-back on a circulant boundary
        cfg.add(IMP_WRONG_SIGN, 20, cw_pos(1023), CW + 32 * 5, 1, "across frames 20 and 21");
        cfg.add(IMP_SLIP, 23, cw_pos(600) + 50, CW - 50 + 32 * 3, 1, "slip-back at 288c+96");
      end

      // SECOND REVIEW
      "first-codeword-burst": begin
        cfg.seed   = 141;
        cfg.frames = 12;
        cfg.add(IMP_WRONG_SIGN, 6, 0, CW, 1, "codeword 0 inverted");
      end
      "circulant-burst": begin
        cfg.seed = 142;
        cfg.frames = 12;
        imp = cfg.add_list(IMP_POSITIONS, 6, 501, 1, "circulant 3 of codeword 501");
        for (int unsigned offset = 0; offset < 32; offset++)
        imp.offsets.push_back(info_line(info_index(3, offset)));
      end
      "start-field-burst": begin
        cfg.seed   = 143;
        cfg.frames = 12;
        // A false stream start on frame 6 would leave frame 5's inverted row uncorrected.
        cfg.add(IMP_WRONG_SIGN, 5, row_pos(300), ROW, 1, "row 300");
        cfg.add(IMP_WRONG_SIGN, 6, longint'(info_line(HDR_START_COL)), longint'(START_W), 1,
                "stream-start field");
      end
      "row-burst": begin
        cfg.seed   = 144;
        cfg.frames = 12;
        cfg.add(IMP_WRONG_SIGN, 6, row_pos(250), ROW, 1, "row 250");
      end

      // REGISTERS
      "counters": begin
        // A slip over exactly frames 4 and 5 inverts their alignment words whole, so the
        // framer follows it with no bit in error; the client stall is placed by the testbench.
        cfg.seed = 151;
        cfg.frames = 10;
        cfg.drops_allowed = 1;
        cfg.quiet = 1500;
        cfg.add(IMP_SLIP, 4, 0, 2 * FRAME, 1, "slip over frames 4 and 5");
      end
      "apb-access": begin
        cfg.seed   = 152;
        cfg.frames = 10;
        cfg.quiet  = 1500;
      end
      "rx-disable": begin
        // Output trails input by about six frames, so frame 10 is the first whose input
        // meets an output packet in progress.
        cfg.seed = 153;
        cfg.frames = 18;
        cfg.ready = READY_ONE_IN_EIGHT;
        cfg.rx_off_frame = 10;
        cfg.rx_on_frame = 12;
      end
      "rx-abort": begin
        cfg.seed = 156;
        cfg.frames = 18;
        cfg.rx_off_frame = 10;
        cfg.rx_on_frame = 12;
      end
      "reset-midtraffic": begin
        cfg.seed   = 154;
        cfg.frames = 12;
      end
      "reset-one-cycle": begin
        cfg.seed = 157;
        cfg.frames = 12;
        cfg.reset_cycles = 1;
      end
      "reset-gap": begin
        // as reset-one-cycle, with the first cycle after each reset idle and a decoy on the bus
        cfg.seed = 160;
        cfg.frames = 12;
        cfg.reset_cycles = 1;
        cfg.reset_gap = 1;
      end
      "rx-enable-gap": begin
        // as rx-disable, with the first cycle of RX_EN set idle and a decoy on the bus
        cfg.seed = 161;
        cfg.frames = 18;
        cfg.ready = READY_ONE_IN_EIGHT;
        cfg.rx_off_frame = 10;
        cfg.rx_on_frame = 12;
        cfg.reset_gap = 1;
        cfg.start_pos = 5 * LANES + 700;
      end
      "irq-loss": begin
        cfg.seed   = 155;
        cfg.frames = 14;
        cfg.add(IMP_LOS, 5, 0, 4 * FRAME, 0, "loss over frames 5 to 8");
      end

      "ber-step": begin
        // 1e-3 up to a window boundary and 1e-2 from there on. The testbench places the step.
        cfg.seed = 159;
        cfg.frames = 18;
        cfg.pre_ber = 1.0e-3;
        cfg.flags_allowed = 1;
        cfg.watchdog = 12000;
      end
      "x-start": begin
        // Run without the random initial state, so every flop of the design starts unknown.
        cfg.seed   = 158;
        cfg.frames = 6;
      end

      // TRANSMIT PATH IN LOOPBACK
      "loopback": begin
        cfg.seed = 171;
        cfg.frames = 12;
        cfg.loopback = 1;
        cfg.tx_valid_permille = 900;
        cfg.line_ready_permille = 950;
        cfg.quiet = 1500;
      end
      "loopback-awgn": begin
        cfg.seed = 172;
        cfg.frames = 10;
        cfg.loopback = 1;
        cfg.pre_ber = 5.0e-3;
      end
      "tx-restart": begin
        cfg.seed = 173;
        cfg.frames = 14;
        cfg.loopback = 1;
        cfg.tx_restart_frame = 6;
      end
      "tx-cut": begin
        cfg.seed = 175;
        cfg.frames = 14;
        cfg.loopback = 1;
        cfg.tx_restart_frame = 7;
        cfg.tx_cut = 1;
      end
      "tx-counters": begin
        // Packets short by 238 beats and by one, long by one beat and by 61.
        cfg.seed = 176;
        cfg.frames = 12;
        cfg.loopback = 1;
        cfg.tx_valid_permille = 900;
        cfg.line_ready_permille = 950;
        cfg.quiet = 1500;
        cfg.tx_beats[3] = 1;
        cfg.tx_beats[4] = BEATS_PER_FRAME - 1;
        cfg.tx_beats[6] = BEATS_PER_FRAME + 1;
        cfg.tx_beats[7] = 120;
        cfg.tx_beats[9] = 300;
      end
      "tx-reset": begin
        cfg.seed = 177;
        cfg.frames = 10;
        cfg.loopback = 1;
        cfg.tx_valid_permille = 950;
        cfg.line_ready_permille = 950;
      end
      "tx-align-like": begin
        // As align-like, through the transmit path: the receiver starts at word 10 of frame
        // 0, ahead of the image, refuses it and locks on frame 2.
        cfg.seed = 174;
        cfg.frames = 10;
        cfg.loopback = 1;
        cfg.payload = PAY_ALIGN_LIKE;
        cfg.start_pos = 10 * LANES;
      end

      default: return null;
    endcase

    // The receive reset cases drive decoy words in the cycles whose word must be dropped.
    cfg.decoys = name inside {"rx-disable", "reset-midtraffic", "reset-one-cycle", "reset-gap",
                              "rx-enable-gap"};

    // The stream starts at a seeded lane and word unless the test placed it. In loopback it
    // starts on a word boundary, where the transmit path begins.
    if (cfg.loopback) cfg.start_set = 1;
    if (cfg.start_pos == 0 && !cfg.start_set) begin
      rng = new(cfg.seed * 31);
      cfg.start_pos = 1 + rng.below(LINE_BITS - 1);
    end
    return cfg;
  endfunction

  // The AWGN runs of the counter test, without and with valid gaps.
  function automatic tb_cfg counters_awgn_config(tb_cfg first, bit gaps);
    tb_cfg cfg;
    cfg = new(first.name);
    cfg.seed = first.seed + 10;
    cfg.frames = 6;
    cfg.pre_ber = 1.0e-2;
    cfg.flags_allowed = 1;
    cfg.quiet = first.quiet;
    cfg.start_pos = first.start_pos;
    if (gaps) cfg.gap = GAP_BURSTY;
    return cfg;
  endfunction

  // The stream after a global reset: new frames, the first alignment word in the first word.
  function automatic tb_cfg after_reset_config(tb_cfg first);
    tb_cfg cfg;
    cfg = new(first.name);
    cfg.seed = first.seed + 10;
    cfg.frames = first.frames;
    cfg.start_pos = 0;
    cfg.start_set = 1;
    cfg.decoys = first.decoys;
    cfg.reset_cycles = first.reset_cycles;
    cfg.reset_gap = first.reset_gap;
    return cfg;
  endfunction

endpackage
