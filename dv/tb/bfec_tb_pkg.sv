// Stimulus, channel impairments, output checks and scoreboard of the top-level testbench.
package bfec_tb_pkg;

  import bfec_pkg::*;
  import bfec_ldpc_pkg::info_line;

  // SIZES
  localparam int unsigned LINE_BITS = LANES * FRAME_CYCLES;
  localparam longint unsigned FRAME_LLRS = longint'(LINE_BITS);
  localparam int unsigned BLOCK_BITS = ROWS * COLS;
  localparam int unsigned HDR_START_COL = HDR_START_LSB;
  localparam int LLR_POS = 15;  // saturated 0
  localparam int LLR_CLEAN = 12;  // noise-free bit at the input scale of the interface
  localparam int LLR_FULL_NEG = -16;  // wrong-sign bursts use the full scale
  localparam int unsigned SEARCH_AHEAD = 24;  // pending frames an output frame is matched against
  localparam int unsigned ALIGN_IMAGE_CW = 200;  // row 100, columns 0..127
  localparam int unsigned SWITCH_FRAMES = 4;  // frames of a stream before it is lost
  localparam int unsigned SWITCH_FIRST_LANE = 300;  // lane offset of the first stream
  localparam int unsigned SWITCH_MFC_STEP = 500;  // counter of stream s starts at 500 s
  localparam int unsigned SWITCH_WEAK_BITS = 40;  // wrong-sign LLRs in the alignment word that misses
  localparam int unsigned SWITCH_TAIL = 2;  // frames of zero LLRs after the last stream

  typedef llr_t [LANES-1:0] llr_word_t;
  typedef logic [AXIS_W-1:0] beat_t;
  typedef logic [AXIS_KEEP_W-1:0] keep_t;
  typedef beat_t beats_t[BEATS_PER_FRAME];
  typedef byte unsigned payload_t[PAYLOAD_BITS];
  typedef byte unsigned line_t[LINE_BITS];
  typedef byte unsigned block_t[BLOCK_BITS];
  typedef byte llrs_t[LINE_BITS];

  localparam keep_t LAST_KEEP = keep_t'({(LAST_BEAT_BITS / 8) {1'b1}});

  // REGISTER MAP
  localparam int unsigned REG_COUNT = 32;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_FR_CFG = 12'h00c;
  localparam logic [11:0] REG_REL_CFG = 12'h010;
  localparam logic [11:0] REG_TX_STATUS = 12'h014;
  localparam logic [11:0] REG_BER_CFG = 12'h018;
  localparam logic [11:0] REG_RX_STATE = 12'h020;
  localparam logic [11:0] REG_RX_HEADER = 12'h024;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] REG_BER_COUNT = 12'h040;
  localparam logic [11:0] REG_BER_STATUS = 12'h044;
  localparam logic [11:0] REG_CNT_INNER_CORR = 12'h080;
  localparam logic [11:0] REG_CNT_SC_FLIPS = 12'h084;
  localparam logic [11:0] REG_CNT_OUTER_CORR = 12'h088;
  localparam logic [11:0] REG_CNT_VETO = 12'h08c;
  localparam logic [11:0] REG_CNT_REFUSED = 12'h090;
  localparam logic [11:0] REG_CNT_STALE = 12'h094;
  localparam logic [11:0] REG_CNT_UNREPLAYED = 12'h098;
  localparam logic [11:0] REG_CNT_CHK_FAIL = 12'h09c;
  localparam logic [11:0] REG_CNT_FRAME_UNCORR = 12'h0a0;
  localparam logic [11:0] REG_CNT_FRAME_OUT = 12'h0a4;
  localparam logic [11:0] REG_CNT_FRAME_DROP = 12'h0a8;
  localparam logic [11:0] REG_CNT_LOCK = 12'h0ac;
  localparam logic [11:0] REG_CNT_LOSS = 12'h0b0;
  localparam logic [11:0] REG_CNT_SLIP = 12'h0b4;
  localparam logic [11:0] REG_CNT_MFC_JUMP = 12'h0b8;
  localparam logic [11:0] REG_CNT_TX_LEN_ERR = 12'h0bc;
  localparam logic [11:0] REG_CNT_TX_FRAME = 12'h100;
  localparam logic [11:0] REG_CNT_TX_SHORT = 12'h104;
  localparam logic [11:0] REG_CNT_TX_LONG = 12'h108;
  localparam int unsigned CNT_COUNT = 16;

  typedef enum {
    REG_RO,
    REG_RW,
    REG_W1C,
    REG_CLR
  } reg_access_e;

  localparam logic [31:0] CTRL_RX_EN = 32'h1;
  localparam logic [31:0] CTRL_TX_EN = 32'h2;
  localparam logic [31:0] RX_STATE_LOCKED = 32'h1;
  localparam logic [31:0] RX_STATE_INVERTED = 32'h2;
  localparam logic [31:0] IRQ_LOCK = 32'h001;
  localparam logic [31:0] IRQ_LOSS = 32'h002;
  localparam logic [31:0] IRQ_SLIP = 32'h004;
  localparam logic [31:0] IRQ_UNCORR = 32'h008;
  localparam logic [31:0] IRQ_DROP = 32'h010;
  localparam logic [31:0] IRQ_CHK_FAIL = 32'h020;
  localparam logic [31:0] IRQ_BER_DONE = 32'h200;
  localparam logic [31:0] IRQ_TX_LEN = 32'h400;
  localparam logic [31:0] IRQ_ALL = 32'h7ff;
  localparam logic [31:0] BER_STATUS_VALID = 32'h100;

  // Address, access, reset value and writable bits of every register, in map order.
  function automatic void reg_info(int unsigned index, output logic [11:0] addr,
                                   output reg_access_e access, output logic [31:0] reset,
                                   output logic [31:0] writable);
    access = REG_RW;
    reset = '0;
    writable = '0;
    case (index)
      0: begin
        addr   = REG_ID;
        access = REG_RO;
        reset  = 32'h4246_4543;
      end
      1: begin
        addr   = REG_VERSION;
        access = REG_RO;
        reset  = 32'h0001_0000;
      end
      2: begin
        addr = REG_CTRL;
        reset = 32'h1;
        writable = 32'h3;
      end
      3: begin
        addr = REG_FR_CFG;
        reset = 32'h0004_0218;
        writable = 32'h0007_077f;
      end
      4: begin
        addr = REG_REL_CFG;
        reset = 32'h0000_0a18;
        writable = 32'h0000_3f7f;
      end
      5: begin
        addr = REG_TX_STATUS;
        writable = 32'hff;
      end
      6: begin
        addr = REG_BER_CFG;
        reset = 32'ha;
        writable = 32'hf;
      end
      7: begin
        addr   = REG_RX_STATE;
        access = REG_RO;
      end
      8: begin
        addr   = REG_RX_HEADER;
        access = REG_RO;
      end
      9: begin
        addr = REG_IRQ_STATUS;
        access = REG_W1C;
        writable = IRQ_ALL;
      end
      10: begin
        addr = REG_IRQ_ENABLE;
        writable = IRQ_ALL;
      end
      11: begin
        addr   = REG_BER_COUNT;
        access = REG_RO;
      end
      12: begin
        addr   = REG_BER_STATUS;
        access = REG_RO;
      end
      29, 30, 31: begin
        addr   = REG_CNT_TX_FRAME + 12'(4 * (index - 29));
        access = REG_CLR;
      end
      default: begin
        addr   = REG_CNT_INNER_CORR + 12'(4 * (index - 13));
        access = REG_CLR;
      end
    endcase
  endfunction

  function automatic string reg_name(logic [11:0] addr);
    case (addr)
      REG_ID: return "ID";
      REG_VERSION: return "VERSION";
      REG_CTRL: return "CTRL";
      REG_FR_CFG: return "FR_CFG";
      REG_REL_CFG: return "REL_CFG";
      REG_TX_STATUS: return "TX_STATUS";
      REG_BER_CFG: return "BER_CFG";
      REG_RX_STATE: return "RX_STATE";
      REG_RX_HEADER: return "RX_HEADER";
      REG_IRQ_STATUS: return "IRQ_STATUS";
      REG_IRQ_ENABLE: return "IRQ_ENABLE";
      REG_BER_COUNT: return "BER_COUNT";
      REG_BER_STATUS: return "BER_STATUS";
      REG_CNT_INNER_CORR: return "CNT_INNER_CORR";
      REG_CNT_SC_FLIPS: return "CNT_SC_FLIPS";
      REG_CNT_OUTER_CORR: return "CNT_OUTER_CORR";
      REG_CNT_VETO: return "CNT_VETO";
      REG_CNT_REFUSED: return "CNT_REFUSED";
      REG_CNT_STALE: return "CNT_STALE";
      REG_CNT_UNREPLAYED: return "CNT_UNREPLAYED";
      REG_CNT_CHK_FAIL: return "CNT_CHK_FAIL";
      REG_CNT_FRAME_UNCORR: return "CNT_FRAME_UNCORR";
      REG_CNT_FRAME_OUT: return "CNT_FRAME_OUT";
      REG_CNT_FRAME_DROP: return "CNT_FRAME_DROP";
      REG_CNT_LOCK: return "CNT_LOCK";
      REG_CNT_LOSS: return "CNT_LOSS";
      REG_CNT_SLIP: return "CNT_SLIP";
      REG_CNT_MFC_JUMP: return "CNT_MFC_JUMP";
      REG_CNT_TX_LEN_ERR: return "CNT_TX_LEN_ERR";
      REG_CNT_TX_FRAME: return "CNT_TX_FRAME";
      REG_CNT_TX_SHORT: return "CNT_TX_SHORT";
      REG_CNT_TX_LONG: return "CNT_TX_LONG";
      default: return $sformatf("0x%03h", addr);
    endcase
  endfunction

  // APB TRANSFER
  typedef enum {
    APB_WHEN_OUT_OF_RESET,   // first cycle with i_rst_n high
    APB_IN_LAST_RESET_CYCLE  // setup phase in the last reset cycle, access phase after it
  } apb_start_e;

  // Side effects the master applies in the access phase, so that the stimulus can follow a
  // write in an exact cycle.
  typedef enum {
    APB_NO_ACTION,
    APB_RX_OFF,
    APB_RX_ON,
    APB_TX_OFF,
    APB_TX_ON
  } apb_action_e;

  class tb_apb_req;
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [2:0] prot;
    apb_start_e start;
    apb_action_e action;
    logic [31:0] rdata;
    bit error;
    bit done;
    bit timeout;
    int unsigned waits;  // access-phase cycles with PREADY low
    realtime queued;
    bit irq_at_setup;  // o_irq in the setup cycle, which the read data also reflects
    longint setup_cycle;
    longint access_cycle;  // the cycle with PREADY high

    function new(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
      this.write = write;
      this.addr = addr;
      this.wdata = wdata;
      this.strb = strb;
      prot = '0;
      start = APB_WHEN_OUT_OF_RESET;
      action = APB_NO_ACTION;
      done = 0;
      error = 0;
      timeout = 0;
      waits = 0;
    endfunction
  endclass

  // REFERENCE MODEL
  // Frames stay in the C wrapper of the model and cross one payload word, line word or beat
  // per call, because Verilator expands a whole-frame array argument element by element.
  localparam int unsigned ROW_INTS = COLS / 32;
  localparam int unsigned LINE_INTS = LANES / 32;
  localparam int unsigned LLR_INTS = LANES / 4;
  localparam int unsigned BEAT_INTS = AXIS_W / 32;
  localparam int unsigned PAYLOAD_WORDS = (PAYLOAD_BITS + 63) / 64;

  import "DPI-C" function void bfec_tx_reset();
  import "DPI-C" function void tbtop_payload_word(
    input int index,
    input longint unsigned bits
  );
  import "DPI-C" function void tbtop_tx_frame(
    input int mfc,
    input int status,
    input int start
  );
  import "DPI-C" function void tbtop_block_row(
    input  int          r,
    output int unsigned words[ROW_INTS]
  );
  import "DPI-C" function void tbtop_line_word(
    input  int          t,
    output int unsigned words[LINE_INTS]
  );
  import "DPI-C" function void tbtop_set_line_word(
    input int t,
    input int unsigned words[LINE_INTS]
  );
  import "DPI-C" function void tbtop_chan_awgn(
    input real pre_ber,
    input int unsigned seed
  );
  import "DPI-C" function void tbtop_llr_word(
    input  int          t,
    output int unsigned words[LLR_INTS]
  );
  import "DPI-C" function void bfec_ldpc_encode(
    input  byte unsigned info[INNER_K],
    output byte unsigned line[INNER_N]
  );
  import "DPI-C" function longint bfec_sc_syndrome(input byte unsigned bits[SC_N]);
  import "DPI-C" function void bfec_rx_reset();
  import "DPI-C" function void tbtop_rx_push_word(input int unsigned words[LLR_INTS]);
  import "DPI-C" function void bfec_rx_end_input();
  import "DPI-C" function int tbtop_rx_pop_frame(
    output int tuser,
    output int mfc
  );
  import "DPI-C" function void tbtop_rx_beat(
    input  int          b,
    output int unsigned words[BEAT_INTS]
  );
  import "DPI-C" function longint bfec_rx_counter(input int id);
  import "DPI-C" function void bfec_rx_config(
    input int fr_thresh,
    input int n_lock,
    input int n_loss,
    input int rel_thresh,
    input int n_burst
  );

  // counter numbers of the model's receiver
  localparam int MODEL_LOCKS = 1;
  localparam int MODEL_LOSSES = 2;
  localparam int MODEL_SLIPS = 3;
  localparam int MODEL_INNER_CORR = 6;
  localparam int MODEL_SC_FLIPS = 9;
  localparam int MODEL_VETOES = 10;
  localparam int MODEL_STALE = 12;
  localparam int MODEL_UNREPLAYED = 14;
  localparam int MODEL_REFUSED = 15;
  localparam int MODEL_OUTER_CORR = 18;
  localparam int MODEL_CONSISTENCY_FAIL = 20;
  localparam int MODEL_UNCORRECTABLE = 21;
  localparam int MODEL_FRAMES_OUT = 22;
  localparam int MODEL_OUTER_LONG = 23;
  localparam int MODEL_FRAMES_IN = 5;

  // RANDOM NUMBERS
  // Every stimulus draw comes from this generator so that a seed gives the same frames in
  // any simulator. The simulator seed only sets the design's initial state.
  class tb_rand;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      void'(next());
    endfunction

    // splitmix64
    function longint unsigned next();
      longint unsigned z;
      state += 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : int'(next() % longint'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction
  endclass

  // FRAME LAYOUT

  // Payload index of block bit [row][col], or -1 for header, outer parity and staircase parity.
  function automatic int payload_index(int unsigned row, int unsigned col);
    int unsigned info;
    int unsigned cw;
    if (col >= INFO_COLS) return -1;
    if (row == 0 && col < HDR_BITS) return -1;
    if (row % OUTER_ROWS == OUTER_ROWS - 1 && col >= OUTER_PAR_COL) return -1;
    info = row * INFO_COLS + col;
    cw   = row / OUTER_ROWS;
    return int'(info) - int'(HDR_BITS) - int'(cw * OUTER_PAR);
  endfunction

  // Block row, column and outer codeword of payload bit n, for messages.
  function automatic string payload_place(int unsigned n);
    localparam int unsigned CW_INFO = OUTER_N - OUTER_PAR;  // payload bits of codewords 1..15
    int unsigned cw;
    int unsigned offset;
    if (n < CW_INFO - HDR_BITS) begin
      cw = 0;
      offset = n + HDR_BITS;
    end else begin
      cw = 1 + (n - (CW_INFO - HDR_BITS)) / CW_INFO;
      offset = (n - (CW_INFO - HDR_BITS)) % CW_INFO;
    end
    return $sformatf(
        "payload bit %0d (row %0d, column %0d, outer codeword %0d)",
        n,
        OUTER_ROWS * cw + offset / INFO_COLS,
        offset % INFO_COLS,
        cw
    );
  endfunction

  // Scrambler bits n .. n+count-1 of a frame, bit i of the result is sequence bit n+i.
  function automatic logic [AW_W-1:0] prbs_bits(logic [MFC_W-1:0] mfc, int unsigned n,
                                                int unsigned count);
    logic [PRBS_W-1:0] s;
    logic [  AW_W-1:0] bits;
    s = prbs_seed(mfc);
    bits = '0;
    for (int unsigned i = 0; i < n + count; i++) begin
      if (i >= n) bits[i-n] = s[PRBS_W-1];
      s = {s[PRBS_W-2:0], s[PRBS_W-1] ^ s[PRBS_TAP-1]};
    end
    return bits;
  endfunction

  function automatic byte wrong_sign(byte unsigned bit_value);
    return (bit_value != 0) ? byte'(LLR_POS) : byte'(LLR_FULL_NEG);
  endfunction

  function automatic int saturate(int value);
    return (value > LLR_POS) ? LLR_POS : (value < LLR_FULL_NEG) ? LLR_FULL_NEG : value;
  endfunction

  // CONFIGURATION
  typedef enum {
    GAP_NONE,
    GAP_RANDOM,  // each cycle valid with probability permille
    GAP_DUTY,    // fixed duty, evenly spread
    GAP_BURSTY,  // runs of valid words and runs of gaps, random lengths
    GAP_EDGES    // 100 to 400 idle cycles before each of the five words around a frame boundary
  } gap_e;

  typedef enum {
    READY_ALWAYS,
    READY_RANDOM,
    READY_ONE_IN_EIGHT
  } ready_e;

  typedef enum {
    PAY_RANDOM,
    PAY_ALIGN_LIKE  // the same payload every frame, holding alignment-word patterns
  } payload_e;

  typedef enum {
    IMP_WRONG_SIGN,  // saturated LLRs of the wrong sign
    IMP_ERASURE,  // zero LLRs
    IMP_SLIP,  // polarity slip at the first LLR, slip-back after the last
    IMP_LOS,  // loss of signal, all-zero LLRs
    IMP_POSITIONS,  // wrong sign on listed line positions of one inner codeword
    IMP_WEAK_FLIP,  // one inner codeword at magnitude 1 with listed information bits flipped
    IMP_KINDS
  } imp_e;

  // One impairment. Positions are stream-wide LLR indices: LLR p of frame f is f*LINE_BITS+p.
  class tb_impairment;
    imp_e kind;
    longint unsigned first;
    longint unsigned count;
    int unsigned offsets[$];  // IMP_POSITIONS: line positions; IMP_WEAK_FLIP: information bits
    bit recoverable;  // the frames it touches must come out correct and unflagged
    string label;

    function new(imp_e kind, longint unsigned first, longint unsigned count, bit recoverable,
                 string label);
      this.kind = kind;
      this.first = first;
      this.count = count;
      this.recoverable = recoverable;
      this.label = label;
    endfunction

    function longint unsigned last();
      return first + count - 1;
    endfunction

    function int unsigned first_frame();
      return int'(first / FRAME_LLRS);
    endfunction

    function int unsigned last_frame();
      return int'(last() / FRAME_LLRS);
    endfunction
  endclass

  class tb_cfg;
    string name;
    longint unsigned seed;
    int unsigned frames;  // frames that must be accounted for at the output
    int unsigned start_pos;  // LLR of frame 0 that the stream begins with
    bit start_set;  // start_pos placed by the test, even at 0
    gap_e gap;
    int unsigned gap_permille;
    ready_e ready;
    int unsigned ready_permille;
    real pre_ber;  // 0: noise-free
    int unsigned awgn_first;  // AWGN on frames awgn_first to awgn_last, the others noise-free
    int unsigned awgn_last;
    payload_e payload;
    int unsigned mfc_first;
    int unsigned status;
    tb_impairment imps[$];
    bit drops_allowed;  // skipped frames are output-buffer drops, reported
    bit flags_allowed;  // any frame may be flagged uncorrectable (noisy channel)
    bit check_latency;
    int unsigned latency_max;
    int unsigned watchdog;
    int unsigned drop_earliest;  // frames after lock before which a drop is an error
    int unsigned rx_off_frame;  // receive path disabled inside this frame (0: never)
    int unsigned rx_on_frame;  // and enabled again with the word holding this frame's first LLR
    int unsigned quiet;  // run on after the last checked frame until the output is idle this long
    bit loopback;  // payload through the transmit path, its line words back into the receiver
    int unsigned tx_valid_permille;  // transmit payload beats offered per 1000 cycles
    int unsigned line_ready_permille;
    int unsigned tx_restart_frame;  // TX_EN cleared and set again ahead of this frame (0: never)
    bit tx_cut;  // and cleared in the middle of the previous frame's packet
    bit decoys;  // words driven while the receive path is in reset carry an alignment word
    int unsigned tx_beats[int unsigned];  // packet length of a frame sent short or long
    int unsigned reset_cycles;  // length of a reset in mid-traffic
    bit gap_garbage;  // gap cycles carry random words and decoys instead of the last word
    int unsigned reset_gap;  // idle cycles after a receive reset before the first word
    int unsigned tail_frames;  // frames sent after the last checked one
    int unsigned fr_thresh;  // FR_CFG fields a case writes after reset
    int unsigned n_lock;
    int unsigned n_loss;
    int unsigned switches;  // streams after the first, each switched in at a loss of lock
    int unsigned switch_distance;  // words from the lost frame to the first switched alignment word

    function new(string name);
      this.name = name;
      seed = 1;
      frames = 12;
      start_pos = 0;
      gap = GAP_NONE;
      gap_permille = 1000;
      ready = READY_ALWAYS;
      ready_permille = 1000;
      pre_ber = 0.0;
      awgn_first = 0;
      awgn_last = '1;
      payload = PAY_RANDOM;
      mfc_first = 0;
      status = 'h5a;
      drops_allowed = 0;
      flags_allowed = 0;
      check_latency = 0;
      latency_max = 1800;
      watchdog = 8000;
      drop_earliest = 0;
      start_set = 0;
      rx_off_frame = 0;
      rx_on_frame = 0;
      quiet = 0;
      loopback = 0;
      tx_valid_permille = 1000;
      line_ready_permille = 1000;
      tx_restart_frame = 0;
      tx_cut = 0;
      decoys = 0;
      reset_cycles = 8;
      gap_garbage = 0;
      reset_gap = 0;
      tail_frames = 8;
      fr_thresh = FR_THRESH_DEF;
      n_lock = N_LOCK_DEF;
      n_loss = N_LOSS_DEF;
      switches = 0;
      switch_distance = 1;
    endfunction

    // Each switch comes one valid word later than the one before it. The checked frames end
    // with the last stream's, and the input ends with frames of zero LLRs.
    function void set_switches(int unsigned count, int unsigned distance);
      switches = count;
      switch_distance = distance;
      frames = 1 + (SWITCH_FRAMES + 1) * count + SWITCH_FRAMES;
      tail_frames = SWITCH_TAIL;
    endfunction

    function logic [31:0] fr_cfg_value();
      return 32'(fr_thresh) | (32'(n_lock) << 8) | (32'(n_loss) << 16);
    endfunction

    function void add(imp_e kind, int unsigned frame, longint unsigned pos, longint unsigned count,
                      bit recoverable, string label);
      tb_impairment imp;
      imp = new(kind, longint'(frame) * FRAME_LLRS + pos, count, recoverable, label);
      imps.push_back(imp);
    endfunction

    function bit awgn_on(int unsigned index);
      return pre_ber > 0.0 && index >= awgn_first && index <= awgn_last;
    endfunction

    // Some frames noisy and some noise-free.
    function bit awgn_partial();
      return pre_ber > 0.0 && (awgn_first > 0 || awgn_last != '1);
    endfunction

    function int unsigned packet_beats(int unsigned index);
      return tx_beats.exists(index) ? tx_beats[index] : BEATS_PER_FRAME;
    endfunction

    function tb_impairment add_list(imp_e kind, int unsigned frame, int unsigned codeword,
                                    bit recoverable, string label);
      tb_impairment imp;
      imp = new(
          kind,
          longint'(frame) * FRAME_LLRS + longint'(INNER_N * codeword),
          longint'(INNER_N),
          recoverable,
          label
      );
      imps.push_back(imp);
      return imp;
    endfunction
  endclass

  // EXPECTED FRAME
  class tb_frame;
    int unsigned index;
    int unsigned mfc;
    bit start;
    beats_t beats;
    bit expected;  // the framer is locked on it, so it must come out, and only then
    bit flag_ok;  // a flagged frame is acceptable
    longint last_input_cycle;
    longint aw_cycle;  // cycle that carried the last LLR of its alignment word
    longint first_word;  // valid word that carried its first LLR, and the lane of it
    int unsigned first_lane;
    bit released;
    bit flagged;
    bit dropped;
    bit discarded;  // lost in a reset of the receive path, so it must not come out
    byte unsigned tx_line[];  // line bits the model's transmitter sends for it

    function new(int unsigned index);
      this.index = index;
      expected = 1;
      flag_ok = 0;
      last_input_cycle = -1;
      aw_cycle = -1;
      first_word = -1;
      first_lane = 0;
    endfunction

    function int unsigned distance(input beats_t other);
      int unsigned bits;
      bits = 0;
      foreach (beats[i]) bits += $countones(beats[i] ^ other[i]);
      return bits;
    endfunction
  endclass

  // STIMULUS: transmitter, channel and impairment injector
  class tb_source;
    tb_cfg cfg;
    tb_frame frames[$];
    payload_t payload;
    byte unsigned block_column[ROWS];  // column 7 and row 7 of the last block sent
    byte unsigned block_row[COLS];
    line_t line;
    llrs_t llr;
    int unsigned next_frame;
    int unsigned limit;
    bit locked_on[];  // the framer is locked on the frame, so it comes out
    bit flag_ok[];
    int unsigned lock_frame;
    int unsigned lock_frames[$];  // frames whose alignment word completes a lock
    int unsigned loss_frames[$];  // frames whose alignment word is the last miss before a loss
    int unsigned injected[IMP_KINDS];
    line_t received[$];  // line frames from the transmit path, waiting for the receiver
    int unsigned received_index[$];
    int unsigned tx_next;  // next frame to go into the transmit path
    int unsigned length;  // LLRs of the frame built last, after which the driver moves on
    int unsigned lane_of[];  // switches: lane offset of each stream's frames
    tb_rand filler;
    int unsigned errors;
    int unsigned checks;

    function new(tb_cfg cfg, int unsigned limit);
      this.cfg = cfg;
      this.limit = limit;
      next_frame = 0;
      length = LINE_BITS;
      filler = new(cfg.seed + 71);
      tx_next = 0;
      errors = 0;
      checks = 0;
      foreach (injected[i]) injected[i] = 0;
      plan();
      bfec_tx_reset();
    endfunction

    // EXPECTATIONS
    // Walks the framer's states over the alignment word of every frame. HUNT takes the first
    // clean word at or after the first one sent in full, PRESYNC needs N_LOCK clean words in
    // a row, and LOCK releases every frame except the one that meets the N_LOSS-th miss in a
    // row. Any impairment over a word is a miss.
    // A reset of the receive path drops lock, and the hunt starts again at the frame whose
    // first word is the first one seen after it.
    function void plan();
      bit aw_hit;
      bit hard[];
      int unsigned hunt_from;
      int unsigned hits;
      int unsigned misses;
      bit locked;
      bit first_of_stream[];

      if (cfg.switches > 0) begin
        plan_switches();
        return;
      end
      locked_on = new[limit];
      first_of_stream = new[limit];
      flag_ok = new[limit];
      hard = new[limit];
      hunt_from = (cfg.start_pos == 0) ? 0 : 1;
      hits = 0;
      misses = 0;
      locked = 0;
      lock_frame = limit;
      for (int unsigned f = 0; f < limit; f++) begin
        longint unsigned aw_first;
        aw_first = longint'(f) * FRAME_LLRS;
        aw_hit   = 1;
        hard[f]  = 0;
        foreach (cfg.imps[i]) begin
          if (cfg.imps[i].first < aw_first + longint'(AW_W) && cfg.imps[i].last() >= aw_first)
            aw_hit = 0;
          if (cfg.imps[i].first_frame() <= f && cfg.imps[i].last_frame() >= f &&
              !cfg.imps[i].recoverable)
            hard[f] = 1;
        end

        locked_on[f] = 0;
        if (cfg.rx_off_frame > 0 && f == cfg.rx_on_frame) begin
          locked = 0;
          hits   = 0;
        end
        if (receiver_off(f)) begin
          locked = 0;
          hits   = 0;
        end else if (locked) begin
          misses = aw_hit ? 0 : misses + 1;
          if (misses >= N_LOSS_DEF) begin
            locked = 0;
            hits   = 0;
            loss_frames.push_back(f);
          end else begin
            locked_on[f] = 1;
          end
        end else if (f >= hunt_from) begin
          hits = aw_hit ? hits + 1 : 0;
          if (hits >= N_LOCK_DEF) begin
            locked = 1;
            misses = 0;
            locked_on[f] = 1;
            first_of_stream[f] = 1;
            lock_frames.push_back(f);
            if (lock_frame == limit) lock_frame = f;
          end
        end
      end

      // A frame next to one that cannot be recovered may be flagged. So may the first frame
      // of a stream on a noisy channel, whose rows no component code has decoded. Where the
      // noise covers only some frames, those and their neighbours may be flagged.
      for (int unsigned f = 0; f < limit; f++)
      if (cfg.awgn_partial() && cfg.awgn_on(f)) hard[f] = 1;
      for (int unsigned f = 0; f < limit; f++)
      flag_ok[f] = cfg.flags_allowed || hard[f] || (f > 0 && hard[f-1]) ||
          (f + 1 < limit && hard[f+1]) || (first_of_stream[f] && cfg.awgn_on(f));
    endfunction

    // STREAM SWITCHES
    // Frame 0 is filler up to the first stream's lane offset. Stream s then takes frames
    // 1+5s to 4+5s, each from a transmitter that starts a stream there, and frame 5+5s holds
    // the first words of its fifth frame, whose alignment word misses, cut after the word
    // that carries the next stream's first LLR. The last stream is followed by zero LLRs.
    // With N_LOCK and N_LOSS of 0 or 1 every stream locks on its first frame and is lost at
    // its fifth.
    function void switch_place(int unsigned index, output int unsigned stream,
                               output int unsigned number);
      stream = (index - 1) / (SWITCH_FRAMES + 1);
      if (stream > cfg.switches) stream = cfg.switches;
      number = index - 1 - (SWITCH_FRAMES + 1) * stream;
    endfunction

    // valid words from the first word of the lost frame to the first word of stream s
    function int unsigned switch_words(int unsigned stream);
      return cfg.switch_distance + stream - 1;
    endfunction

    // One stream in four starts on a word boundary and one in four with its alignment word
    // split over two words.
    function void plan_switches();
      tb_rand rng;
      int unsigned stream;
      int unsigned number;
      locked_on = new[limit];
      flag_ok = new[limit];
      lane_of = new[cfg.switches + 1];
      rng = new(cfg.seed * 31);
      lane_of[0] = SWITCH_FIRST_LANE;
      for (int unsigned s = 1; s <= cfg.switches; s++)
      case (s % 4)
        1: lane_of[s] = 0;
        3: lane_of[s] = rng.range(LANES - AW_W + 1, LANES - 1);
        default: lane_of[s] = rng.range(1, LANES - AW_W);
      endcase
      lock_frame = 1;
      for (int unsigned f = 1; f < limit; f++) begin
        switch_place(f, stream, number);
        locked_on[f] = number < SWITCH_FRAMES;
        if (number == 0) lock_frames.push_back(f);
        if (number == SWITCH_FRAMES) loss_frames.push_back(f);
      end
    endfunction

    // Clean LLRs of random bits over the lanes ahead of a stream's first frame.
    function void fill_filler(int unsigned first, int unsigned count);
      longint unsigned bits;
      for (int unsigned i = 0; i < count; i++) begin
        if (i % 64 == 0) bits = filler.next();
        llr[first+i] = bits[i%64] ? byte'(-LLR_CLEAN) : byte'(LLR_CLEAN);
      end
    endfunction

    function tb_frame build_switch();
      tb_frame frame;
      byte unsigned prev[ROWS];
      int unsigned stream;
      int unsigned number;
      int unsigned cut;
      frame = new(next_frame);
      frame.expected = locked_on[next_frame];
      frame.flag_ok = 0;
      if (next_frame == 0) begin
        frame.mfc = 0;
        frame.start = 0;
        foreach (frame.beats[b]) frame.beats[b] = '0;
        fill_filler(0, lane_of[0]);
        length = lane_of[0];
        frames.push_back(frame);
        next_frame++;
        return frame;
      end

      switch_place(next_frame, stream, number);
      frame.mfc = (SWITCH_MFC_STEP * stream + number) % (1 << MFC_W);
      frame.start = (number == 0);
      fill_payload(next_frame);
      prev = block_column;
      model_tx_frame(frame);
      if (!frame.start) check_staircase(prev);
      pack_beats(frame);
      channel(frame);

      // the lost frame: a weak miss, then the next stream's filler
      if (number == SWITCH_FRAMES && stream < cfg.switches) begin
        for (int unsigned p = 0; p < SWITCH_WEAK_BITS; p++)
        llr[p] = (line[p] != 0) ? 8'sd1 : -8'sd1;
        cut = switch_words(stream + 1) * LANES - lane_of[stream];
        fill_filler(cut, lane_of[stream+1]);
        length = cut + lane_of[stream+1];
      end else if (number >= SWITCH_FRAMES) begin
        foreach (llr[p]) llr[p] = 0;
      end
      frames.push_back(frame);
      next_frame++;
      return frame;
    endfunction

    // Polarity changes between the alignment words of consecutive locked frames, each of
    // which the framer counts as a slip.
    function int unsigned slips();
      int unsigned count;
      count = 0;
      for (int unsigned f = 1; f < limit; f++)
      if (locked_on[f] && locked_on[f-1] && aw_inverted(f) != aw_inverted(f - 1)) count++;
      return count;
    endfunction

    function bit aw_inverted(int unsigned f);
      longint unsigned aw_first;
      aw_first = longint'(f) * FRAME_LLRS;
      foreach (cfg.imps[i])
      if (cfg.imps[i].kind == IMP_SLIP && cfg.imps[i].first <= aw_first &&
          cfg.imps[i].last() >= aw_first + AW_W - 1)
        return 1;
      return 0;
    endfunction

    // The receive path is held in reset over the alignment word of the frame.
    function bit receiver_off(int unsigned f);
      return cfg.rx_off_frame > 0 && f > cfg.rx_off_frame && f < cfg.rx_on_frame;
    endfunction

    // MODEL TRANSMITTER AND CHANNEL
    function void model_tx_frame(tb_frame frame);
      int unsigned row[ROW_INTS];
      int unsigned word[LINE_INTS];
      for (int unsigned i = 0; i < PAYLOAD_WORDS; i++) begin
        longint unsigned bits;
        bits = '0;
        for (int unsigned n = 0; n < 64 && 64 * i + n < PAYLOAD_BITS; n++)
        bits[n] = payload[64*i+n][0];
        tbtop_payload_word(i, bits);
      end
      tbtop_tx_frame(int'(frame.mfc), int'(cfg.status), int'(frame.start));

      for (int unsigned r = 0; r < ROWS; r++) begin
        tbtop_block_row(r, row);
        block_column[r] = byte'(row[0][7]);
        if (r == 7) for (int unsigned c = 0; c < COLS; c++) block_row[c] = byte'(row[c/32][c%32]);
      end
      for (int unsigned t = 0; t < FRAME_CYCLES; t++) begin
        tbtop_line_word(t, word);
        for (int unsigned l = 0; l < LANES; l++) line[LANES*t+l] = byte'(word[l/32][l%32]);
      end
    endfunction

    // AWGN LLRs of line[] into llr[].
    function void model_awgn(int unsigned seed);
      int unsigned word[LINE_INTS];
      int unsigned llrs[LLR_INTS];
      for (int unsigned t = 0; t < FRAME_CYCLES; t++) begin
        foreach (word[i]) word[i] = '0;
        for (int unsigned l = 0; l < LANES; l++) word[l/32][l%32] = line[LANES*t+l][0];
        tbtop_set_line_word(t, word);
      end
      tbtop_chan_awgn(cfg.pre_ber, seed);

      for (int unsigned t = 0; t < FRAME_CYCLES; t++) begin
        tbtop_llr_word(t, llrs);
        for (int unsigned l = 0; l < LANES; l++) llr[LANES*t+l] = byte'(llrs[l/4][8*(l%4)+:8]);
      end
    endfunction

    function void fill_payload(int unsigned index);
      tb_rand rng;
      longint unsigned word;
      if (cfg.payload == PAY_ALIGN_LIKE) begin
        if (index == 0) align_like_payload();
        for (int unsigned n = 0; n < 32; n++) payload[PAYLOAD_BITS-32+n] = byte'(index >> n & 1);
        return;
      end
      rng = new(cfg.seed * 1_000_003 + longint'(index));
      for (int unsigned n = 0; n < PAYLOAD_BITS; n++) begin
        if (n % 64 == 0) word = rng.next();
        payload[n] = byte'(word[n%64]);
      end

      // a short packet leaves the rest of the frame zero
      for (int unsigned n = cfg.packet_beats(index) * AXIS_W; n < PAYLOAD_BITS; n++)
      payload[n] = 0;
    endfunction

    // Client data repeated every frame but for a frame number in its last 32 bits: raw copies of the alignment word, and at codeword
    // ALIGN_IMAGE_CW the word's image under the scrambler of frame 0, so that frame 0 carries
    // a second alignment word on the line ahead of frame 1's.
    function void align_like_payload();
      logic [AW_W-1:0] image;
      int n;
      tb_rand rng;
      rng = new(cfg.seed);
      foreach (payload[i]) payload[i] = byte'(rng.below(2));
      for (int unsigned row = 3; row < ROWS; row += 37) begin
        for (int unsigned col = 0; col < AW_W; col++) begin
          n = payload_index(row, col + 64);
          if (n >= 0) payload[n] = byte'(ALIGN_WORD[col]);
        end
      end
      n = payload_index(ALIGN_IMAGE_CW / 2, 0);
      image = ALIGN_WORD ^ prbs_bits(MFC_W'(cfg.mfc_first), n, AW_W);
      for (int unsigned k = 0; k < AW_W; k++) payload[n+k] = byte'(image[k]);
    endfunction

    function void pack_beats(tb_frame frame);
      foreach (frame.beats[b]) frame.beats[b] = '0;
      for (int unsigned n = 0; n < PAYLOAD_BITS; n++)
      frame.beats[n/AXIS_W][n%AXIS_W] = payload[n][0];
    endfunction

    // Staircase code (index, 7) of the transmitted stream must have a zero syndrome; this
    // catches a transmitter state lost between calls into the model.
    function void check_staircase(input byte unsigned prev[ROWS]);
      byte unsigned bits[SC_N];
      longint syn;
      for (int unsigned p = 0; p < COLS; p++) begin
        bits[p] = prev[p];
        bits[COLS+p] = block_row[p];
      end
      syn = bfec_sc_syndrome(bits);
      checks++;
      if (syn != 0) begin
        errors++;
        $error("stimulus: staircase code of frame %0d row 7 has syndrome %h", next_frame, syn);
      end
    endfunction

    function bit can_build();
      if (cfg.loopback) return received.size() > 0;
      return next_frame < limit;
    endfunction

    // Multiframe counter and stream start of a frame: from the test's first counter on, or in
    // loopback from 0 at the start of each stream of the transmit path.
    function void header_of(tb_frame frame);
      int unsigned first;
      if (!cfg.loopback) begin
        frame.mfc   = (cfg.mfc_first + frame.index) % (1 << MFC_W);
        frame.start = (frame.index == 0);
        return;
      end
      first = (cfg.tx_restart_frame > 0 && frame.index >= cfg.tx_restart_frame) ?
          cfg.tx_restart_frame : 0;
      frame.mfc = (frame.index - first) % (1 << MFC_W);
      frame.start = (frame.index == first);
    endfunction

    // Next payload for the transmit path: its record, with the line the model sends for it.
    function tb_frame prepare_tx();
      tb_frame frame;
      byte unsigned prev[ROWS];
      frame = new(tx_next);
      header_of(frame);
      frame.expected = locked_on[tx_next];
      frame.flag_ok  = flag_ok[tx_next];
      fill_payload(tx_next);
      prev = block_column;
      model_tx_frame(frame);
      if (tx_next > 0 && !frame.start) check_staircase(prev);
      pack_beats(frame);
      frame.tx_line = new[LINE_BITS];
      foreach (line[p]) frame.tx_line[p] = line[p];
      frames.push_back(frame);
      tx_next++;
      return frame;
    endfunction

    // Next frame of the receiver's input from the transmit path's line, through the channel.
    function tb_frame build_received();
      tb_frame frame;
      next_frame = received_index.pop_front();
      frame = frames[next_frame];
      line = received.pop_front();
      channel(frame);
      next_frame++;
      return frame;
    endfunction

    function void channel(tb_frame frame);
      if (cfg.awgn_on(frame.index)) begin
        model_awgn(32'(cfg.seed * 7919 + longint'(frame.index)));
      end else begin
        foreach (llr[p]) llr[p] = (line[p] != 0) ? byte'(-LLR_CLEAN) : byte'(LLR_CLEAN);
      end
      foreach (cfg.imps[i]) inject(cfg.imps[i]);
    endfunction

    // Builds the next frame into llr[] and returns its record.
    function tb_frame build();
      tb_frame frame;
      byte unsigned prev[ROWS];
      length = LINE_BITS;
      if (cfg.switches > 0) return build_switch();
      if (cfg.loopback) return build_received();
      frame = new(next_frame);
      header_of(frame);
      frame.expected = locked_on[next_frame];
      frame.flag_ok  = flag_ok[next_frame];
      fill_payload(next_frame);
      prev = block_column;
      model_tx_frame(frame);
      if (next_frame > 0) check_staircase(prev);
      pack_beats(frame);
      channel(frame);
      frames.push_back(frame);
      next_frame++;
      return frame;
    endfunction

    // IMPAIRMENT INJECTOR
    function void inject(tb_impairment imp);
      longint unsigned base;
      int unsigned low;
      int unsigned high;
      base = longint'(next_frame) * FRAME_LLRS;
      if (imp.last() < base || imp.first >= base + FRAME_LLRS) return;
      low  = (imp.first > base) ? 32'(imp.first - base) : 0;
      high = (imp.last() < base + FRAME_LLRS) ? 32'(imp.last() - base) : LINE_BITS - 1;
      injected[imp.kind]++;
      case (imp.kind)
        IMP_WRONG_SIGN: for (int unsigned p = low; p <= high; p++) llr[p] = wrong_sign(line[p]);
        IMP_ERASURE, IMP_LOS: for (int unsigned p = low; p <= high; p++) llr[p] = 0;
        IMP_SLIP:
        for (int unsigned p = low; p <= high; p++) llr[p] = byte'(saturate(-int'(llr[p])));
        IMP_POSITIONS:
        foreach (imp.offsets[i]) llr[low+imp.offsets[i]] = wrong_sign(line[low+imp.offsets[i]]);
        IMP_WEAK_FLIP: weak_flip(low, imp.offsets);
        default: ;
      endcase
    endfunction

    // Received as a valid inner codeword that differs from the sent one in the listed
    // information bits (each with its two parity bits), at magnitude 1 so that no bit of it
    // is reliable at any threshold. The inner decoder cannot see these errors, so the
    // staircase must fix them.
    function void weak_flip(int unsigned low, int unsigned bits[$]);
      byte unsigned info[INNER_K];
      byte unsigned flip[INNER_N];
      foreach (info[k]) info[k] = 0;
      foreach (bits[i]) info[bits[i]] = 1;
      bfec_ldpc_encode(info, flip);
      for (int unsigned p = 0; p < INNER_N; p++)
      llr[low+p] = ((line[low+p] ^ flip[p]) != 0) ? -8'sd1 : 8'sd1;
    endfunction
  endclass

  // LINE DRIVER: words in line order from an arbitrary start, with valid gaps
  class tb_driver;
    tb_cfg cfg;
    tb_source source;
    tb_rand rng;
    tb_frame current;
    int unsigned pos;
    int unsigned duty_acc;
    int unsigned run_left;
    bit run_valid;
    longint unsigned words;
    longint unsigned gaps;
    longint pause_at;  // no word from this one on until released
    tb_rand junk;
    int unsigned edge_left;  // idle cycles still to go before the next word
    longint edge_word;  // word whose gap has been placed

    function new(tb_cfg cfg, tb_source source);
      this.cfg = cfg;
      this.source = source;
      rng = new(cfg.seed + 17);
      junk = new(cfg.seed + 59);
      edge_left = 0;
      edge_word = -1;
      current = source.can_build() ? source.build() : null;
      pos = cfg.start_pos;
      duty_acc = 0;
      run_left = 0;
      run_valid = 1;
      words = 0;
      gaps = 0;
      pause_at = -1;
    endfunction

    function bit done();
      return current == null && source.next_frame >= source.limit && !source.can_build();
    endfunction

    // In loopback the next frame may still be on its way through the transmit path.
    function bit waiting();
      if (current == null && source.can_build()) current = source.build();
      return current == null;
    endfunction

    function bit paused();
      return pause_at >= 0 && words >= longint'(pause_at);
    endfunction

    // Index of the input word that carries a stream position.
    function longint unsigned word_of(longint unsigned position);
      return (position - longint'(cfg.start_pos)) / longint'(LANES);
    endfunction

    function bit valid_next();
      case (cfg.gap)
        GAP_NONE: return 1;
        GAP_RANDOM: return rng.below(1000) < cfg.gap_permille;
        GAP_DUTY: begin
          duty_acc += cfg.gap_permille;
          if (duty_acc >= 1000) begin
            duty_acc -= 1000;
            return 1;
          end
          return 0;
        end
        GAP_BURSTY: begin
          if (run_left == 0) begin
            run_valid = !run_valid;
            run_left  = run_valid ? rng.range(1, 40) : rng.range(1, 6);
          end
          run_left--;
          return run_valid;
        end
        GAP_EDGES: begin
          if (edge_left > 0) begin
            edge_left--;
            return 0;
          end
          if (current != null && edge_word != longint'(words) && near_boundary()) begin
            edge_word = longint'(words);
            edge_left = rng.range(100, 400) - 1;
            return 0;
          end
          return 1;
        end
        default: return 1;
      endcase
    endfunction

    // The next word is one of the last two words before the word that holds a frame's first
    // LLR, that word, or one of the two after it. With the stream starting at lane 1025 or
    // later of a frame boundary, the alignment word is split over that word and the next one.
    function bit near_boundary();
      int unsigned word;
      int unsigned boundary;
      int unsigned distance;
      word = pos / LANES;
      boundary = (pos % LANES == 0) ? 0 : FRAME_CYCLES - 1;
      distance = (word + FRAME_CYCLES - boundary) % FRAME_CYCLES;
      return distance <= 2 || distance >= FRAME_CYCLES - 2;
    endfunction

    // Bus contents of an idle cycle: random LLRs, or a decoy that holds the alignment word,
    // followed by header zero bits, at the lane of the stream's own boundary or at a random
    // lane, in either polarity.
    function llr_word_t garbage_word();
      llr_word_t word;
      longint unsigned bits;
      int unsigned kind;
      int unsigned lane;
      bit inverted;
      for (int unsigned l = 0; l < LANES; l++) begin
        if (l % 12 == 0) bits = junk.next();
        word[l] = llr_t'(bits[4:0]);
        bits = bits >> 5;
      end
      kind = junk.below(4);
      if (kind < 2) return word;
      lane = (kind == 2) ? (LANES - pos % LANES) % LANES : junk.below(LANES - 288);
      inverted = junk.below(2) == 1;
      for (int unsigned i = 0; i < 288 && lane + i < LANES; i++)
      if ((i < AW_W && ALIGN_WORD[i]) != inverted) word[lane+i] = llr_t'(-LLR_CLEAN);
      else word[lane+i] = llr_t'(LLR_CLEAN);
      return word;
    endfunction

    // Next input word. ended is the index of the frame whose last LLR it carries, or -1, and
    // aligned that of the frame whose alignment word it completes.
    function void next_word(output llr_word_t word, output int ended, output int aligned);
      ended   = -1;
      aligned = -1;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (current == null) begin
          word[lane] = '0;
          continue;
        end
        if (pos == 0) begin
          current.first_word = longint'(words);
          current.first_lane = lane;
        end
        word[lane] = llr_t'(source.llr[pos]);
        pos++;
        if (pos == AW_W) aligned = int'(current.index);
        if (pos == source.length) begin
          ended = int'(current.index);
          pos = 0;
          current = source.can_build() ? source.build() : null;
        end
      end
      words++;
    endfunction
  endclass

  // TRANSMIT SIDE: payload packets into the TX AXI4-Stream port, line words out of it
  class tb_tx;
    tb_cfg cfg;
    tb_source source;
    tb_rand rng;
    tb_frame packet;  // frame whose packet is offered
    int unsigned beat;  // next beat of the packet
    bit tvalid;
    beat_t tdata;
    keep_t tkeep;
    bit tlast;
    bit line_ready;
    bit abandon;  // drop the packet in progress at the next edge
    int unsigned abandoned;
    longint enable_cycle;  // TX_EN set from this cycle on
    longint disable_cycle;  // and cleared from this one
    int unsigned hold_from;  // no packet from this frame on until released
    longint first_ready;  // first cycle with o_tx_tready high after TX_EN was set
    line_t line;
    int unsigned words;  // line words of the frame being captured
    int unsigned captured;  // line frames complete
    longint unsigned beats_sent;
    longint unsigned line_words;
    longint unsigned line_stalls;
    int unsigned errors;
    longint unsigned checks;

    function new(tb_cfg cfg, tb_source source);
      this.cfg = cfg;
      this.source = source;
      rng = new(cfg.seed + 43);
      packet = null;
      tvalid = 0;
      tdata = '0;
      tkeep = '0;
      tlast = 0;
      line_ready = 1;
      abandon = 0;
      abandoned = 0;
      enable_cycle = -1;
      disable_cycle = -1;
      hold_from = (cfg.tx_restart_frame > 0) ? cfg.tx_restart_frame : source.limit;
      first_ready = -1;
      words = 0;
      captured = 0;
      beats_sent = 0;
      line_words = 0;
      line_stalls = 0;
      errors = 0;
      checks = 0;
    endfunction

    function void fail(string text);
      errors++;
      $error("transmit: %s", text);
    endfunction

    function void enable(longint cycle);
      enable_cycle = cycle;
      first_ready  = -1;
    endfunction

    // TX_EN cleared: the path is in reset from the given cycle, so a frame part-way out on the
    // line is abandoned.
    // Frames not fully out on the line are abandoned, and the source restarts at a packet
    // boundary with the next frame.
    // The abandon itself waits for the step of that cycle, so the transfers of the cycle
    // before it are still counted in the frame they belong to.
    function void disable_path(longint cycle);
      disable_cycle = cycle;
    endfunction

    function void abandon_frames(longint cycle);
      checks++;
      if (!cfg.tx_cut && words != 0)
        fail($sformatf("TX_EN cleared with %0d words of frame %0d sent", words, captured));
      if (cfg.tx_cut)
        $display(
            "[%0d] transmit: TX_EN cleared with %0d words of line frame %0d taken",
            cycle - 1,
            words,
            captured
        );
      words = 0;
      if (!cfg.tx_cut) return;
      abandon = 1;
      for (int unsigned k = captured; k < source.tx_next; k++) begin
        source.frames[k].expected = 0;
        abandoned++;
      end
      captured = source.tx_next;
    endfunction

    function void release_hold();
      hold_from = source.limit;
    endfunction

    // The port is closed unless TX_EN is set in the cycle and in the one before, going by
    // when each write applies.
    function bit in_reset(longint cycle);
      if (enable_cycle < 0 || cycle <= enable_cycle) return 1;
      return disable_cycle > enable_cycle && cycle >= disable_cycle;
    endfunction

    // A short packet is padded with zero payload, and the beats of a long one past beat 238
    // carry a filler pattern that must be dropped.
    function void load_beat();
      tdata = (beat < BEATS_PER_FRAME) ? packet.beats[beat] : {(AXIS_W / 32) {32'hdead_beef}};
      tlast = (beat == cfg.packet_beats(packet.index) - 1);
      tkeep = (tlast && beat == BEATS_PER_FRAME - 1) ? LAST_KEEP : '1;
    endfunction

    // One clock edge: the transfers of the closing cycle, then the inputs of the next one.
    function void step(longint cycle, bit rst_low, logic tx_tready, logic line_valid,
                       logic [LANES-1:0] line_bits);
      if (cycle == disable_cycle) abandon_frames(cycle);
      checks++;
      if ((rst_low || in_reset(cycle)) && (tx_tready !== 1'b0 || line_valid !== 1'b0))
        fail($sformatf(
             "cycle %0d: o_tx_tready %b, o_line_valid %b while the transmit path is in reset%s",
             cycle,
             tx_tready,
             line_valid,
             (!rst_low && disable_cycle >= 0) ? $sformatf(
                 " (TX_EN clear from cycle %0d)", disable_cycle
             ) : ""
             ));
      if (!in_reset(cycle) && tx_tready === 1'b1 && first_ready < 0) first_ready = cycle;

      // payload beat
      if (tvalid && tx_tready) begin
        beats_sent++;
        beat++;
        if (beat == cfg.packet_beats(packet.index)) packet = null;
      end

      // line word; one sent in reset is reported above and not taken
      if (line_valid === 1'b1 && line_ready && !rst_low && !in_reset(cycle)) capture(line_bits);
      else if (line_valid === 1'b1) line_stalls++;

      if (abandon) begin
        abandon = 0;
        packet  = null;
        tvalid  = 0;
      end

      // next cycle: a beat stays offered until taken
      if (!(tvalid && !tx_tready)) begin
        if (packet != null && beat < cfg.packet_beats(packet.index)) load_beat();
        else if (source.tx_next < source.limit && source.tx_next < hold_from) begin
          packet = source.prepare_tx();
          beat   = 0;
          load_beat();
        end
        tvalid = packet != null && rng.below(1000) < cfg.tx_valid_permille;
      end
      line_ready = rng.below(1000) < cfg.line_ready_permille;
    endfunction

    // Where the alignment word starts in a captured frame that does not match, for messages.
    // Which word of an abandoned frame the first captured word equals, for messages.
    function string first_word_source();
      for (int unsigned k = 0; k < source.frames.size(); k++) begin
        if (source.frames[k].expected || source.frames[k].tx_line.size() == 0) continue;
        for (int unsigned w = 0; w < FRAME_CYCLES; w++) begin
          bit same;
          same = 1;
          for (int unsigned lane = 0; lane < LANES && same; lane++)
          same = line[lane] == source.frames[k].tx_line[w*LANES+lane];
          if (same) return $sformatf(", its first word is word %0d of abandoned frame %0d", w, k);
        end
      end
      return "";
    endfunction

    function string align_at();
      for (int unsigned start = 0; start + AW_W <= LINE_BITS; start++) begin
        bit found;
        found = 1;
        for (int unsigned i = 0; i < AW_W && found; i++) found = line[start+i] == ALIGN_WORD[i];
        if (found)
          return $sformatf(
              ", alignment word at line position %0d (word %0d, lane %0d)",
              start,
              start / LANES,
              start % LANES
          );
      end
      return ", no alignment word in it";
    endfunction

    // Every line frame must equal the model transmitter's for the same payload, counter,
    // status and stream start.
    function void capture(logic [LANES-1:0] bits);
      tb_frame frame;
      int unsigned differ;
      int first_diff;
      line_words++;
      for (int unsigned lane = 0; lane < LANES; lane++) line[words*LANES+lane] = byte'(bits[lane]);
      words++;
      if (words < FRAME_CYCLES) return;
      words = 0;
      checks++;
      if (captured >= source.frames.size()) begin
        fail($sformatf("line frame %0d sent with no payload given for it", captured));
        captured++;
        return;
      end
      frame = source.frames[captured];
      differ = 0;
      first_diff = -1;
      foreach (line[p])
      if (line[p] != frame.tx_line[p]) begin
        differ++;
        if (first_diff < 0) first_diff = p;
      end
      if (differ > 0)
        fail($sformatf(
             "line frame %0d (mfc %0d%s): %0d bits differ from the model, the first at line position %0d (codeword %0d, bit %0d)%s%s",
             captured,
             frame.mfc,
             frame.start ? ", stream start" : "",
             differ,
             first_diff,
             first_diff / INNER_N,
             first_diff % INNER_N,
             align_at(),
             abandoned > 0 ? first_word_source() : ""
             ));
      source.received.push_back(line);
      source.received_index.push_back(captured);
      captured++;
    endfunction
  endclass

  // AXI4-STREAM SINK with backpressure and framing checks
  class tb_sink;
    tb_cfg cfg;
    tb_rand rng;
    beats_t beats;
    int unsigned beat_count;
    bit hold;  // tvalid was high without tready in the previous cycle
    beat_t hold_data;
    keep_t hold_keep;
    bit hold_last;
    bit hold_user;
    longint stall_first;  // tready held low over these cycles
    longint stall_last;
    longint unsigned accepted;
    longint unsigned stalled;
    longint unsigned last_beats;  // tlast beats accepted, short packets included
    longint unsigned user_beats;  // of which with tuser set
    longint last_cycles[$];  // cycle of every tlast beat accepted
    int unsigned errors;
    longint unsigned checks;

    // receive path in reset
    bit rx_off;
    longint off_cycle;  // first cycle with RX_EN clear
    bit off_pending;  // a beat offered before the reset is still waiting
    bit off_held;  // there was one when RX_EN fell
    bit off_data_error;
    bit off_open;  // a packet has begun and needs its closing beat
    bit off_quiet_error;
    int unsigned closed;  // packets ended by a closing beat

    function new(tb_cfg cfg);
      this.cfg = cfg;
      rng = new(cfg.seed + 29);
      beat_count = 0;
      hold = 0;
      stall_first = -1;
      stall_last = -1;
      accepted = 0;
      stalled = 0;
      last_beats = 0;
      user_beats = 0;
      errors = 0;
      checks = 0;
      rx_off = 0;
      closed = 0;
    endfunction

    function bit ready_next(longint cycle);
      if (cycle >= stall_first && cycle <= stall_last) return 0;
      case (cfg.ready)
        READY_ALWAYS: return 1;
        READY_RANDOM: return rng.below(1000) < cfg.ready_permille;
        READY_ONE_IN_EIGHT: return (cycle % 8) != 7;
        default: return 1;
      endcase
    endfunction

    function void fail(string text);
      errors++;
      $error("output: %s", text);
    endfunction

    // Tlast beats accepted up to and including a cycle.
    function longint unsigned lasts_until(longint cycle);
      longint unsigned count;
      count = 0;
      foreach (last_cycles[i]) if (last_cycles[i] <= cycle) count++;
      return count;
    endfunction

    // RX_EN falls at the start of cycle off. From then on only a beat already offered and a
    // closing beat (tlast and tuser set, tkeep all ones, zero data) may leave.
    function void receive_off(longint off);
      rx_off = 1;
      off_cycle = off;
      off_quiet_error = 0;
    endfunction

    function void receive_on();
      checks++;
      if (off_pending || off_open)
        fail("packet still open when the receive path was enabled again");
      rx_off = 0;
    endfunction

    // One clock edge, closing cycle. Returns 1 when a frame has been completed into beats.
    function bit sample (longint cycle, bit tvalid, bit tready, beat_t tdata, keep_t tkeep,
                         bit tlast, bit tuser, output bit frame_user);
      bit complete;
      bit closing;
      complete   = 0;
      closing    = 0;
      frame_user = 0;

      if (rx_off && cycle == off_cycle) begin
        off_pending = hold;
        off_held = hold;
        off_open = hold || beat_count > 0;
        off_data_error = 0;
      end

      // data held while not accepted
      if (hold) begin
        checks++;
        if (!tvalid) fail("tvalid dropped before the beat was accepted");
        else if (tdata !== hold_data || tkeep !== hold_keep || tlast !== hold_last ||
                 (tlast && tuser !== hold_user))
          fail("beat changed while tvalid was high and tready low");
      end
      hold = tvalid && !tready;
      hold_data = tdata;
      hold_keep = tkeep;
      hold_last = tlast;
      hold_user = tuser;
      if (tvalid && !tready) stalled++;

      // nothing new while the receive path is in reset
      if (rx_off && cycle >= off_cycle && tvalid && !off_pending) begin
        checks++;
        if (!off_open) begin
          if (!off_quiet_error) fail("tvalid high while the receive path is in reset");
          off_quiet_error = 1;
        end else if (tlast !== 1'b1 || tuser !== 1'b1 || tkeep !== '1 || tdata !== '0) begin
          // reported once; the packet still needs its closing beat
          if (!off_data_error)
            fail($sformatf(
                 "cycle %0d: beat %0d (tlast %b, tuser %b) offered %0d cycles after RX_EN fell is not a closing beat",
                 cycle,
                 beat_count,
                 tlast,
                 tuser,
                 cycle - off_cycle
                 ));
          off_data_error = 1;
        end else begin
          closing = 1;
        end
      end

      if (!(tvalid && tready)) return 0;

      // framing of an accepted beat
      accepted++;
      checks++;
      if (tlast) begin
        last_beats++;
        if (tuser) user_beats++;
        last_cycles.push_back(cycle);
      end
      if (rx_off && cycle >= off_cycle) begin
        if (off_pending) begin
          off_pending = 0;
          off_open = !tlast;
        end else if (off_data_error && !closing) begin
          beat_count++;
          return 0;
        end else if (closing) begin
          closed++;
          off_open   = 0;
          beat_count = 0;
          return 0;
        end
      end
      if ($isunknown({tdata, tkeep, tlast}) || (tlast && $isunknown(tuser)))
        fail($sformatf("unknown bits in beat %0d", beat_count));
      if (beat_count < BEATS_PER_FRAME) beats[beat_count] = tdata;
      beat_count++;
      if (beat_count < BEATS_PER_FRAME) begin
        if (tlast) fail($sformatf("tlast on beat %0d of a frame", beat_count - 1));
        if (tkeep !== '1) fail($sformatf("tkeep %h on beat %0d", tkeep, beat_count - 1));
      end else if (beat_count == BEATS_PER_FRAME) begin
        if (!tlast) fail("no tlast on beat 238");
        if (tkeep !== LAST_KEEP) fail($sformatf("tkeep %h on the last beat", tkeep));
        if (tdata[AXIS_W-1:LAST_BEAT_BITS] !== '0) fail("unused bits of the last beat not zero");
      end else if (tlast) begin
        fail($sformatf("frame of %0d beats", beat_count));
      end
      if (tlast) begin
        complete   = (beat_count == BEATS_PER_FRAME);
        frame_user = tuser;
        beat_count = 0;
      end
      return complete;
    endfunction
  endclass

  // RECEIVE MODEL
  // The model's frame-level receiver sees the same valid words as the design and releases its
  // frames in input order, with no output buffer. Design frames are paired with model frames
  // in order, skipping the model frames of the design's counted drops and of expected frames
  // the design never released, so that one missing frame does not shift every later pair.
  class tb_out_frame;
    beats_t beats;
    bit user;
    int unsigned mfc;
    int unsigned drops_before;  // frames dropped or missed by the design just ahead of this one

    function new(input beats_t beats, bit user, int unsigned mfc, int unsigned drops_before);
      this.beats = beats;
      this.user = user;
      this.mfc = mfc;
      this.drops_before = drops_before;
    endfunction
  endclass

  class tb_model;
    tb_out_frame released[$];
    tb_out_frame expected[$];
    int unsigned word_llr[LLR_INTS];
    int unsigned compared;
    int unsigned flagged;  // compared frames that the model flags
    bit show;  // print every pair
    int unsigned errors;
    longint unsigned checks;

    function new();
      compared = 0;
      flagged  = 0;
      show     = 0;
      errors   = 0;
      checks   = 0;
      bfec_rx_reset();
    endfunction

    function void push(llr_word_t word);
      foreach (word_llr[i]) word_llr[i] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++)
      word_llr[lane/4][8*(lane%4)+:8] = byte'(word[lane]);
      tbtop_rx_push_word(word_llr);
    endfunction

    function void fail(string text);
      errors++;
      $error("model: %s", text);
    endfunction

    function void take_model();
      int tuser;
      int mfc;
      beats_t beats;
      tb_out_frame frame;
      int unsigned words[BEAT_INTS];
      while (tbtop_rx_pop_frame(
          tuser, mfc
      ) != 0) begin
        foreach (beats[b]) begin
          tbtop_rx_beat(b, words);
          for (int unsigned w = 0; w < BEAT_INTS; w++) beats[b][32*w+:32] = words[w];
        end
        frame = new(beats, tuser != 0, mfc, 0);
        expected.push_back(frame);
      end
    endfunction

    // Pairs what both sides have released so far.
    function void compare();
      tb_out_frame mine;
      tb_out_frame theirs;
      int unsigned bits;
      take_model();
      while (released.size() > 0 && expected.size() > released[0].drops_before) begin
        mine = released.pop_front();
        repeat (mine.drops_before) void'(expected.pop_front());
        theirs = expected.pop_front();
        compared++;
        checks++;
        if (theirs.user) flagged++;
        if (show)
          $display("model: pair %0d, design counter %0d tuser %0b, model counter %0d tuser %0b",
                   compared, mine.mfc, mine.user, theirs.mfc, theirs.user);
        if (mine.user != theirs.user)
          fail($sformatf(
               "frame with counter %0d: tuser %0b, the model gives %0b",
               mine.mfc,
               mine.user,
               theirs.user
               ));
        if (!mine.user && !theirs.user && mine.mfc != theirs.mfc)
          fail($sformatf(
               "design released the frame with counter %0d, the model %0d", mine.mfc, theirs.mfc));
        bits = 0;
        foreach (mine.beats[b]) bits += $countones(mine.beats[b] ^ theirs.beats[b]);
        if (bits != 0) begin
          fail($sformatf(
               "frame with counter %0d (tuser %0b, model %0b): %0d payload bits differ from the model",
               mine.mfc,
               mine.user,
               theirs.user,
               bits
               ));
          if (bits <= 8)
            for (int unsigned n = 0; n < PAYLOAD_BITS; n++)
            if (mine.beats[n/AXIS_W][n%AXIS_W] != theirs.beats[n/AXIS_W][n%AXIS_W])
              $display(
                  "  %s: design %0b, model %0b",
                  payload_place(
                      n
                  ),
                  mine.beats[n/AXIS_W][n%AXIS_W],
                  theirs.beats[n/AXIS_W][n%AXIS_W]
              );
        end
      end
    endfunction

    // Corrections of every frame the model decoded, in the order the framer released them:
    // inner corrections as the frame entered the handoff, the staircase flips made in that
    // step, and outer corrections as the frame left the outer decoder. Called after each word.
    longint inner_of[$];
    longint flips_at[$];
    longint outer_of[$];
    longint seen[3] = '{0, 0, 0};

    function void note_corrections();
      longint now[3];
      now[0] = bfec_rx_counter(MODEL_INNER_CORR);
      now[1] = bfec_rx_counter(MODEL_SC_FLIPS);
      now[2] = bfec_rx_counter(MODEL_OUTER_CORR);
      if (bfec_rx_counter(MODEL_FRAMES_IN) > inner_of.size()) begin
        inner_of.push_back(now[0] - seen[0]);
        flips_at.push_back(now[1] - seen[1]);
        seen[0] = now[0];
        seen[1] = now[1];
      end
      while (bfec_rx_counter(
          MODEL_FRAMES_OUT
      ) > outer_of.size()) begin
        outer_of.push_back(now[2] - seen[2]);
        seen[2] = now[2];
      end
    endfunction

    // At the end the model is flushed, and every design frame must have found its pair.
    function void close();
      bfec_rx_end_input();
      compare();
      checks++;
      if (released.size() > 0)
        fail($sformatf(
             "%0d design frames have no model frame, the first with counter %0d",
             released.size(),
             released[0].mfc
             ));
    endfunction
  endclass

  // SCOREBOARD
  class tb_scoreboard;
    tb_cfg cfg;
    tb_source source;
    tb_model model;
    int unsigned next_index;
    int unsigned out_frames;
    int unsigned flagged;
    int unsigned drops;
    int unsigned missed;  // expected frames that never came out
    int unsigned drops_reported;  // drops and misses already passed on to the model comparison
    int unsigned discarded;
    int unsigned model_compared;
    int last_mfc;  // multiframe counter of the last frame out
    int first_drop;  // frame index of the first drop
    int first_release;
    int unsigned errors;
    longint unsigned checks;
    longint latency_min;
    longint latency_max;
    longint latency_sum;
    int unsigned latency_count;

    function new(tb_cfg cfg, tb_source source);
      this.cfg = cfg;
      this.source = source;
      model = new();
      next_index = 0;
      out_frames = 0;
      flagged = 0;
      drops = 0;
      missed = 0;
      drops_reported = 0;
      discarded = 0;
      model_compared = 0;
      last_mfc = -1;
      first_drop = -1;
      first_release = -1;
      errors = 0;
      checks = 0;
      latency_min = -1;
      latency_max = 0;
      latency_sum = 0;
      latency_count = 0;
    endfunction

    function void fail(string text);
      errors++;
      $error("scoreboard: %s", text);
    endfunction

    // Frames skipped ahead of a released one.
    function void skip(int unsigned index);
      tb_frame frame;
      frame = source.frames[index];
      checks++;
      if (!frame.expected) return;
      if (frame.discarded) return;
      if (cfg.drops_allowed && first_release >= 0) begin
        frame.dropped = 1;
        drops++;
        if (first_drop < 0) first_drop = int'(index);
        if (index < first_release + cfg.drop_earliest)
          fail($sformatf(
               "frame %0d dropped only %0d frames after lock", index, index - first_release));
        return;
      end
      missed++;
      fail($sformatf("frame %0d (mfc %0d) was never released", index, frame.mfc));
    endfunction

    function void to_model(input beats_t beats, bit user, int unsigned mfc);
      tb_out_frame frame;
      frame = new(beats, user, mfc, drops + missed - drops_reported);
      drops_reported = drops + missed;
      model.released.push_back(frame);
      model.compare();
    endfunction

    function int find_equal(input beats_t beats, int unsigned low, int unsigned high);
      for (int unsigned k = low; k < high && k < source.frames.size(); k++)
      if (source.frames[k].distance(beats) == 0) return int'(k);
      return -1;
    endfunction

    // Frame sent from low to high that is closest to an output frame, low if none is
    function void nearest_frame(input beats_t beats, int unsigned low, int unsigned high,
                                output int unsigned best, output int unsigned best_distance);
      int unsigned distance;
      best = low;
      best_distance = PAYLOAD_BITS + 1;
      for (int unsigned k = low; k < high && k < source.frames.size(); k++) begin
        distance = source.frames[k].distance(beats);
        if (distance < best_distance) begin
          best = k;
          best_distance = distance;
        end
      end
    endfunction

    // Debug: +trace_frames names the frame sent that each output frame equals, or the nearest.
    function void trace_frame(input beats_t beats, bit user, longint cycle);
      int unsigned best;
      int unsigned best_distance;
      nearest_frame(beats, 0, source.frames.size(), best, best_distance);
      $display("[%0d] output frame %0d, tuser %0b: %s frame %0d (counter %0d)%s", cycle,
               out_frames, user, best_distance == 0 ? "equal to" : "nearest", best,
               source.frames[best].mfc, best_distance == 0 ? "" : $sformatf(
               ", %0d bits apart", best_distance));
    endfunction

    function void frame_out(input beats_t beats, bit user, longint cycle);
      int found;
      int unsigned best;
      int unsigned best_distance;
      tb_frame frame;
      if ($test$plusargs("trace_frames")) trace_frame(beats, user, cycle);
      out_frames++;
      checks++;
      found = find_equal(beats, next_index, next_index + SEARCH_AHEAD);

      // A frame equal to no pending payload is placed at the pending frame it is closest to,
      // or else at the next frame the framer is locked on.
      if (found < 0) begin
        nearest_frame(beats, next_index, next_index + SEARCH_AHEAD, best, best_distance);
        if (best_distance >= PAYLOAD_BITS / 8) begin
          best = next_index;
          while (best < source.frames.size() && !source.frames[best].expected) best++;
        end
        if (!user) begin
          int older;
          older = find_equal(beats, 0, next_index);
          if (older >= 0) begin
            fail($sformatf(
                 "frame %0d released again or out of order (expected frame %0d next)",
                 older,
                 next_index
                 ));
            return;
          end
          if (best < source.frames.size())
            fail($sformatf(
                 "unflagged frame differs from frame %0d (mfc %0d) in %0d bits",
                 best,
                 source.frames[best].mfc,
                 source.frames[best].distance(
                     beats
                 )
                 ));
        end
        found = int'(best);
      end
      if (found >= source.frames.size()) begin
        fail("frame released beyond the last transmitted frame");
        return;
      end

      for (int unsigned k = next_index; k < found; k++) skip(k);
      frame = source.frames[found];
      if (frame.discarded)
        fail($sformatf("frame %0d came out although the receive path was reset", found));
      to_model(beats, user, frame.mfc);
      next_index = found + 1;
      last_mfc = int'(frame.mfc);
      frame.released = 1;
      frame.flagged = user;
      if (first_release < 0) first_release = found;
      if (!frame.expected)
        fail($sformatf("frame %0d released while the framer cannot be locked on it", found));
      if (user) begin
        flagged++;
        if (!frame.flag_ok && !cfg.flags_allowed)
          fail($sformatf("frame %0d (mfc %0d) flagged uncorrectable", found, frame.mfc));
        else $display("[%0d] frame %0d flagged uncorrectable", cycle, found);
      end

      // latency from the frame's last input word to its last beat
      if (frame.last_input_cycle >= 0) begin
        longint latency;
        latency = cycle - frame.last_input_cycle;
        latency_sum += latency;
        latency_count++;
        if (latency_min < 0 || latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (cfg.check_latency && latency > longint'(cfg.latency_max))
          fail($sformatf("frame %0d latency %0d cycles, above %0d", found, latency, cfg.latency_max
               ));
      end
    endfunction

    // Frames up to the test's count are all accounted for.
    function bit finished();
      return next_index >= cfg.frames;
    endfunction

    function void close();
      for (int unsigned k = 0; k < cfg.frames && k < source.frames.size(); k++) begin
        checks++;
        if (!source.frames[k].released && source.frames[k].expected &&
            !source.frames[k].dropped && !source.frames[k].discarded && k >= next_index)
          fail($sformatf("frame %0d never came out", k));
      end
      if (cfg.check_latency && latency_count == 0) fail("no latency measured");
      close_model();
    endfunction

    // Frames not out yet and below a limit are lost in a reset of the receive path.
    function void discard_pending(int unsigned below);
      for (int unsigned k = next_index; k < below && k < source.frames.size(); k++) begin
        if (!source.frames[k].expected || source.frames[k].discarded) continue;
        source.frames[k].discarded = 1;
        discarded++;
      end
    endfunction

    function void close_model();
      model.close();
      errors += model.errors;
      checks += model.checks;
      model_compared += model.compared;
    endfunction

    // The receive path restarts: what came out so far is paired with the model, and a new
    // model instance takes the words seen from now on.
    function void restart_model();
      close_model();
      model = new();
    endfunction
  endclass

endpackage
