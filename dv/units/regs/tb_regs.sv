module tb_regs;
  import bfec_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam bit [31:0] MAX = 32'hFFFF_FFFF;

  // REGISTER MAP
  typedef enum int {
    RO,
    RW,
    W1C,
    CLR
  } access_e;

  localparam int R_ID = 0;
  localparam int R_VERSION = 1;
  localparam int R_CTRL = 2;
  localparam int R_FR_CFG = 3;
  localparam int R_REL_CFG = 4;
  localparam int R_TX_STATUS = 5;
  localparam int R_BER_CFG = 6;
  localparam int R_RX_STATE = 7;
  localparam int R_RX_HEADER = 8;
  localparam int R_IRQ_STATUS = 9;
  localparam int R_IRQ_ENABLE = 10;
  localparam int R_BER_COUNT = 11;
  localparam int R_BER_STATUS = 12;
  localparam int R_CNT = 13;
  localparam int COUNTERS = 19;
  localparam int NREGS = R_CNT + COUNTERS;

  // counters in map order
  localparam int C_INNER = 0;
  localparam int C_FLIPS = 1;
  localparam int C_OUTER = 2;
  localparam int C_VETO = 3;
  localparam int C_REFUSED = 4;
  localparam int C_STALE = 5;
  localparam int C_UNREPLAYED = 6;
  localparam int C_CHK_FAIL = 7;
  localparam int C_UNCORR = 8;
  localparam int C_FRAME_OUT = 9;
  localparam int C_DROP = 10;
  localparam int C_LOCK = 11;
  localparam int C_LOSS = 12;
  localparam int C_SLIP = 13;
  localparam int C_MFC_JUMP = 14;
  localparam int C_TX_LEN = 15;
  localparam int C_TX_FRAME = 16;
  localparam int C_TX_SHORT = 17;
  localparam int C_TX_LONG = 18;

  // interrupt bits
  localparam int I_LOCK = 0;
  localparam int I_LOSS = 1;
  localparam int I_SLIP = 2;
  localparam int I_UNCORR = 3;
  localparam int I_DROP = 4;
  localparam int I_CHK_FAIL = 5;
  localparam int I_SATURATED = 6;
  localparam int I_MFC_JUMP = 7;
  localparam int I_OVERLOAD = 8;
  localparam int I_BER_DONE = 9;
  localparam int I_TX_LEN = 10;
  localparam int IRQS = 11;

  string          reg_name  [NREGS];
  bit      [11:0] reg_addr  [NREGS];
  access_e        reg_access[NREGS];
  bit      [31:0] reg_reset [NREGS];
  bit      [31:0] reg_fields[NREGS];  // defined bits

  function automatic void map_entry(int r, string name, bit [11:0] addr, access_e access,
                                    bit [31:0] reset, bit [31:0] fields);
    reg_name[r]   = name;
    reg_addr[r]   = addr;
    reg_access[r] = access;
    reg_reset[r]  = reset;
    reg_fields[r] = fields;
  endfunction

  function automatic void map_init();
    string counter_names[COUNTERS] = '{
        "CNT_INNER_CORR",
        "CNT_SC_FLIPS",
        "CNT_OUTER_CORR",
        "CNT_VETO",
        "CNT_REFUSED",
        "CNT_STALE",
        "CNT_UNREPLAYED",
        "CNT_CHK_FAIL",
        "CNT_FRAME_UNCORR",
        "CNT_FRAME_OUT",
        "CNT_FRAME_DROP",
        "CNT_LOCK",
        "CNT_LOSS",
        "CNT_SLIP",
        "CNT_MFC_JUMP",
        "CNT_TX_LEN_ERR",
        "CNT_TX_FRAME",
        "CNT_TX_SHORT",
        "CNT_TX_LONG"
    };
    map_entry(R_ID, "ID", 12'h000, RO, 32'h4246_4543, MAX);
    map_entry(R_VERSION, "VERSION", 12'h004, RO, 32'h0001_0000, MAX);
    map_entry(R_CTRL, "CTRL", 12'h008, RW, 32'h0000_0001, 32'h0000_0003);
    map_entry(R_FR_CFG, "FR_CFG", 12'h00C, RW, 32'h0004_0218, 32'h0007_077F);
    map_entry(R_REL_CFG, "REL_CFG", 12'h010, RW, 32'h0000_0A18, 32'h0000_3F7F);
    map_entry(R_TX_STATUS, "TX_STATUS", 12'h014, RW, 32'h0000_0000, 32'h0000_00FF);
    map_entry(R_BER_CFG, "BER_CFG", 12'h018, RW, 32'h0000_000A, 32'h0000_000F);
    map_entry(R_RX_STATE, "RX_STATE", 12'h020, RO, 32'h0, 32'h0000_0003);
    map_entry(R_RX_HEADER, "RX_HEADER", 12'h024, RO, 32'h0, 32'h00FF_FFFF);
    map_entry(R_IRQ_STATUS, "IRQ_STATUS", 12'h030, W1C, 32'h0, 32'h0000_07FF);
    map_entry(R_IRQ_ENABLE, "IRQ_ENABLE", 12'h034, RW, 32'h0, 32'h0000_07FF);
    map_entry(R_BER_COUNT, "BER_COUNT", 12'h040, RO, 32'h0, MAX);
    map_entry(R_BER_STATUS, "BER_STATUS", 12'h044, RO, 32'h0, 32'h00FF_010F);
    for (int i = 0; i < COUNTERS; i++) begin
      bit [11:0] addr = (i < C_TX_FRAME) ? 12'h080 + 12'(4 * i) : 12'h100 + 12'(4 * (i - C_TX_FRAME));
      map_entry(R_CNT + i, counter_names[i], addr, CLR, 32'h0, MAX);
    end
  endfunction

  function automatic int map_index(bit [11:0] addr);
    for (int r = 0; r < NREGS; r++) if (reg_addr[r] == addr) return r;
    return -1;
  endfunction

  // EVENT INPUTS
  typedef struct packed {
    logic        locked;
    logic        inverted;
    logic        lock;
    logic        loss;
    logic        slip;
    logic [10:0] inner;
    logic [4:0]  flips;
    logic [3:0]  veto;
    logic [3:0]  stale;
    logic [3:0]  refused;
    logic        unreplayed;
    logic [6:0]  outer;
    logic        frame_out;
    logic        uncorr;
    logic        drop;
    logic        chk_fail;
    logic        mfc_jump;
    logic [15:0] mfc;
    logic [7:0]  hdr_status;
    logic        tx_frame;
    logic        tx_short;
    logic        tx_long;
    logic        ho_frame;    // closes BER windows, counted nowhere
  } ev_t;

  function automatic bit [31:0] ev_count(ev_t e, int c);
    case (c)
      C_INNER: return 32'(e.inner);
      C_FLIPS: return 32'(e.flips);
      C_OUTER: return 32'(e.outer);
      C_VETO: return 32'(e.veto);
      C_REFUSED: return 32'(e.refused);
      C_STALE: return 32'(e.stale);
      C_UNREPLAYED: return 32'(e.unreplayed);
      C_CHK_FAIL: return 32'(e.chk_fail);
      C_UNCORR: return 32'(e.uncorr);
      C_FRAME_OUT: return 32'(e.frame_out);
      C_DROP: return 32'(e.drop);
      C_LOCK: return 32'(e.lock);
      C_LOSS: return 32'(e.loss);
      C_SLIP: return 32'(e.slip);
      C_MFC_JUMP: return 32'(e.mfc_jump);
      C_TX_LEN: return 32'(e.tx_short) + 32'(e.tx_long);
      C_TX_FRAME: return 32'(e.tx_frame);
      C_TX_SHORT: return 32'(e.tx_short);
      default: return 32'(e.tx_long);
    endcase
  endfunction

  // An event of count n on counter c alone, the status fields left as they are.
  function automatic ev_t ev_set(ev_t e, int c, bit [31:0] n);
    case (c)
      C_INNER: e.inner = 11'(n);
      C_FLIPS: e.flips = 5'(n);
      C_OUTER: e.outer = 7'(n);
      C_VETO: e.veto = 4'(n);
      C_REFUSED: e.refused = 4'(n);
      C_STALE: e.stale = 4'(n);
      C_UNREPLAYED: e.unreplayed = n[0];
      C_CHK_FAIL: e.chk_fail = n[0];
      C_UNCORR: e.uncorr = n[0];
      C_FRAME_OUT: e.frame_out = n[0];
      C_DROP: e.drop = n[0];
      C_LOCK: e.lock = n[0];
      C_LOSS: e.loss = n[0];
      C_SLIP: e.slip = n[0];
      C_MFC_JUMP: e.mfc_jump = n[0];
      C_TX_LEN: begin
        // the total of the two length events
        e.tx_short = n >= 1;
        e.tx_long  = n >= 2;
      end
      C_TX_FRAME: e.tx_frame = n[0];
      C_TX_SHORT: e.tx_short = n[0];
      default: e.tx_long = n[0];
    endcase
    return e;
  endfunction

  function automatic bit [31:0] ev_max(int c);
    case (c)
      C_INNER: return 32'd2047;
      C_FLIPS: return 32'd31;
      C_OUTER: return 32'd127;
      C_VETO, C_REFUSED, C_STALE: return 32'd15;
      C_TX_LEN: return 32'd2;
      default: return 32'd1;
    endcase
  endfunction

  function automatic ev_t ev_clear_counts(ev_t e);
    for (int c = 0; c < COUNTERS; c++) e = ev_set(e, c, 0);
    e.ho_frame = 1'b0;
    return e;
  endfunction

  function automatic bit [IRQS-1:0] ev_irqs(ev_t e);
    bit [IRQS-1:0] set = '0;
    set[I_LOCK] = e.lock;
    set[I_LOSS] = e.loss;
    set[I_SLIP] = e.slip;
    set[I_UNCORR] = e.uncorr;
    set[I_DROP] = e.drop;
    set[I_CHK_FAIL] = e.chk_fail;
    set[I_MFC_JUMP] = e.mfc_jump;
    set[I_OVERLOAD] = e.refused != 0 || e.unreplayed;
    set[I_TX_LEN] = e.tx_short || e.tx_long;
    return set;
  endfunction

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  ev_t ev = '0;
  rx_cfg_t rx_cfg;
  logic rx_en_nxt;
  logic tx_en;
  logic [7:0] tx_status;
  logic irq;

  always #1 clk = ~clk;

  bfec_regs u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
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
      .i_fr_locked(ev.locked),
      .i_fr_inverted(ev.inverted),
      .i_fr_ev_lock(ev.lock),
      .i_fr_ev_loss(ev.loss),
      .i_fr_ev_slip(ev.slip),
      .i_ho_ev_inner_corr(ev.inner),
      .i_ho_ev_frame(ev.ho_frame),
      .i_sw_ev_flips(ev.flips),
      .i_sw_ev_veto(ev.veto),
      .i_sw_ev_stale(ev.stale),
      .i_sw_ev_refused(ev.refused),
      .i_sw_ev_unreplayed(ev.unreplayed),
      .i_ro_ev_outer_corr(ev.outer),
      .i_ro_ev_frame_out(ev.frame_out),
      .i_ro_ev_frame_uncorr(ev.uncorr),
      .i_ro_ev_frame_drop(ev.drop),
      .i_ro_ev_chk_fail(ev.chk_fail),
      .i_ro_ev_mfc_jump(ev.mfc_jump),
      .i_ro_hdr_mfc(ev.mfc),
      .i_ro_hdr_status(ev.hdr_status),
      .i_tx_ev_frame(ev.tx_frame),
      .i_tx_ev_len_short(ev.tx_short),
      .i_tx_ev_len_long(ev.tx_long),
      .o_rx_cfg(rx_cfg),
      .o_rx_en_nxt(rx_en_nxt),
      .o_tx_en(tx_en),
      .o_tx_status(tx_status),
      .o_irq(irq)
  );

  // CHECK BOOKKEEPING
  int errors = 0;
  int checks = 0;
  int completions = 0;
  longint cycle = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endtask

  // REFERENCE MODEL
  // State as seen during the current cycle, advanced at each rising edge.
  bit [31:0] m_reg[NREGS];
  bit m_live = 1'b0;  // a reset edge has been seen
  bit m_ready;
  bit [11:0] cap_addr;
  bit cap_write;
  bit cap_err;
  bit [31:0] cap_data;
  ev_t ev_d1;
  ev_t ev_d2;
  bit sat_pending;
  bit [31:0] ber_acc;
  int ber_frames;

  // scenario coverage
  int cov_clear_kept[COUNTERS];
  int cov_saturated[COUNTERS];
  int cov_w1c_kept[IRQS];
  int cov_irq_set[IRQS];
  int cov_ber_restart_frame;
  int cov_ber_restart_close;
  int cov_ber_windows;
  int cov_ber_wrap;
  int cov_ber_saturated;
  int cov_first_cycle_access;
  int cov_reset_wait;
  int cov_errors;
  bit rst_prev = 1'b0;
  logic rx_en_nxt_d;  // the DUT's forecast of RX_EN for the cycle that follows
  bit ready_prev_rst = 1'b0;

  function automatic void model_reset();
    for (int r = 0; r < NREGS; r++) m_reg[r] = reg_reset[r];
    m_ready = 1'b0;
    ev_d1 = '0;
    ev_d2 = '0;
    sat_pending = 1'b0;
    ber_acc = '0;
    ber_frames = 0;
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic bit [31:0] sat_add(bit [31:0] a, bit [31:0] b);
    bit [32:0] sum = {1'b0, a} + {1'b0, b};
    return sum[32] ? MAX : sum[31:0];
  endfunction

  task automatic model_check();
    bit ready_now = m_ready && rst_n;
    bit [31:0] enabled = m_reg[R_IRQ_STATUS] & m_reg[R_IRQ_ENABLE];
    check(pready === ready_now, $sformatf("PREADY %b, expected %b", pready, ready_now));
    if (ready_now && psel && penable) begin
      completions++;
      check(pslverr === cap_err, $sformatf(
            "PSLVERR %b at 0x%03h, expected %b", pslverr, cap_addr, cap_err));
      if (!cap_write) begin
        check(prdata === (cap_err ? 32'h0 : cap_data), $sformatf(
              "read 0x%03h gave 0x%08h, expected 0x%08h", cap_addr, prdata, cap_err ? 0 : cap_data
              ));
      end
    end
    check(irq === (enabled != 0), $sformatf("o_irq %b, status and enable 0x%08h", irq, enabled));
    check(rx_cfg.rx_en === m_reg[R_CTRL][0], "rx_en");
    check(rx_en_nxt_d === m_reg[R_CTRL][0], "rx_en_nxt a cycle earlier");
    check(tx_en === m_reg[R_CTRL][1], "tx_en");
    check(rx_cfg.fr_thresh === m_reg[R_FR_CFG][6:0], "fr_thresh");
    check(rx_cfg.n_lock === m_reg[R_FR_CFG][10:8], "n_lock");
    check(rx_cfg.n_loss === m_reg[R_FR_CFG][18:16], "n_loss");
    check(rx_cfg.rel_thresh === m_reg[R_REL_CFG][6:0], "rel_thresh");
    check(rx_cfg.n_burst === m_reg[R_REL_CFG][13:8], "n_burst");
    check(tx_status === m_reg[R_TX_STATUS][7:0], "tx_status");
  endtask

  function automatic void model_step();
    bit [31:0] next[NREGS] = m_reg;
    bit capture = psel && !m_ready;
    bit commit = psel && penable && m_ready && cap_write && !cap_err;
    bit [31:0] wmask = strobe_mask(pstrb);
    bit sat_next = 1'b0;
    bit [IRQS-1:0] irq_set;
    bit [31:0] irq_clear = '0;
    bit restart;
    bit ber_done;
    int k;
    bit [31:0] ber_sum;
    bit [31:0] base_acc;
    int base_frames;
    bit [31:0] total;
    ev_t ev_in;

    // writes to RW registers
    for (int r = 0; r < NREGS; r++) begin
      if (commit && cap_addr == reg_addr[r] && reg_access[r] == RW) begin
        next[r] = (m_reg[r] & ~(wmask & reg_fields[r])) | (pwdata & wmask & reg_fields[r]);
      end
    end

    // counters take the events of the previous cycle
    for (int c = 0; c < COUNTERS; c++) begin
      bit [31:0] inc = ev_count(ev_d1, c);
      bit clear = commit && cap_addr == reg_addr[R_CNT+c];
      next[R_CNT+c] = clear ? inc : sat_add(m_reg[R_CNT+c], inc);
      if (m_reg[R_CNT+c] != MAX && next[R_CNT+c] == MAX) begin
        sat_next = 1'b1;
        cov_saturated[c]++;
      end
      if (clear && inc != 0) cov_clear_kept[c]++;
    end

    // BER window takes the corrections and frame of two cycles ago
    restart = commit && cap_addr == reg_addr[R_BER_CFG];
    k = int'(next[R_BER_CFG][3:0]);
    ber_sum = 32'(ev_d2.inner) + 32'(ev_d2.flips) + 32'(ev_d2.outer);
    base_acc = restart ? 0 : ber_acc;
    base_frames = restart ? 0 : ber_frames;
    total = sat_add(base_acc, ber_sum);
    ber_done = ev_d2.ho_frame && base_frames == (1 << k) - 1;
    if (restart && ev_d2.ho_frame) cov_ber_restart_frame++;
    if (restart && ber_done) cov_ber_restart_close++;
    if (ber_done) begin
      bit [7:0] windows = m_reg[R_BER_STATUS][23:16] + 8'd1;
      next[R_BER_COUNT]  = total;
      next[R_BER_STATUS] = {8'h0, windows, 7'h0, 1'b1, 4'h0, 4'(k)};
      if (total == MAX) cov_ber_saturated++;
      if (windows == 0) cov_ber_wrap++;
      cov_ber_windows++;
      ber_acc = '0;
      ber_frames = 0;
    end else begin
      ber_acc = total;
      ber_frames = base_frames + int'(ev_d2.ho_frame);
    end

    // interrupt status
    irq_set = ev_irqs(ev_d1);
    irq_set[I_SATURATED] = sat_pending;
    irq_set[I_BER_DONE] = ber_done;
    if (commit && cap_addr == reg_addr[R_IRQ_STATUS]) begin
      irq_clear = pwdata & wmask & reg_fields[R_IRQ_STATUS];
    end
    for (int b = 0; b < IRQS; b++) begin
      if (irq_set[b]) cov_irq_set[b]++;
      if (irq_set[b] && irq_clear[b]) cov_w1c_kept[b]++;
    end
    next[R_IRQ_STATUS] = (m_reg[R_IRQ_STATUS] & ~irq_clear) | 32'(irq_set);
    sat_pending = sat_next;

    // Status follows the inputs of this cycle. The inputs of the first cycle after a reset are
    // dropped, because the paths behind them run one cycle into every reset.
    ev_in = rst_prev ? ev : '0;
    next[R_RX_STATE] = {30'h0, ev_in.inverted, ev_in.locked};
    next[R_RX_HEADER] = {8'h0, ev_in.hdr_status, ev_in.mfc};

    // bus capture reads the registers as they stand in this cycle
    if (capture) begin
      int r = map_index(paddr);
      cap_addr  = paddr;
      cap_write = pwrite;
      cap_err   = r < 0 || (pwrite && reg_access[r] == RO);
      cap_data  = r < 0 ? 32'h0 : m_reg[r];
      if (cap_err) cov_errors++;
    end
    m_ready = capture;

    m_reg   = next;
    ev_d2   = ev_d1;
    ev_d1   = ev_in;
  endfunction

  always @(posedge clk) begin
    if (m_live) model_check();
    if (rst_n && !rst_prev && psel && !penable) cov_first_cycle_access++;
    if (rst_n && !rst_prev && psel && penable) cov_reset_wait++;
    if (!rst_n) begin
      model_reset();
      m_live = 1'b1;
    end else if (m_live) begin
      model_step();
    end
    rst_prev = rst_n;
    rx_en_nxt_d = rx_en_nxt;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // APB DRIVER
  // Every task below starts and ends at a falling edge, where all stimulus changes.
  bit [31:0] last_rdata;
  bit last_err;

  task automatic bus_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = 12'($urandom);
    pwdata = $urandom;
    pstrb = 4'($urandom);
  endtask

  task automatic apb(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
    end
    last_rdata = prdata;
    last_err   = pslverr;
    @(negedge clk);
    bus_idle();
  endtask

  task automatic apb_read(bit [11:0] addr, output bit [31:0] data);
    apb(1'b0, addr, $urandom, 4'($urandom));
    data = last_rdata;
  endtask

  task automatic apb_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
  endtask

  // Read a register and compare it with a value the test expects, besides the model.
  task automatic expect_read(int r, bit [31:0] value, string what);
    bit [31:0] data;
    apb_read(reg_addr[r], data);
    check(data === value && !last_err, $sformatf(
          "%s: %s read 0x%08h, expected 0x%08h", what, reg_name[r], data, value));
  endtask

  task automatic read_all();
    bit [31:0] data;
    for (int r = 0; r < NREGS; r++) apb_read(reg_addr[r], data);
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // EVENT DRIVER
  typedef enum int {
    EV_MANUAL,
    EV_RANDOM,
    EV_FULL
  } ev_mode_e;

  ev_mode_e ev_mode = EV_MANUAL;
  int ev_rate = 30;  // percent of cycles with each event
  bit [COUNTERS-1:0] ev_enable = '1;
  bit ho_frame_enable = 1'b1;

  function automatic ev_t ev_random(ev_t e);
    for (int c = 0; c < COUNTERS; c++) begin
      bit [31:0] n = 0;
      if (ev_enable[c] && $urandom_range(99) < ev_rate) begin
        n = ($urandom_range(3) == 0) ? ev_max(c) : $urandom_range(ev_max(c));
      end
      e = ev_set(e, c, n);
    end
    e.ho_frame = ho_frame_enable && $urandom_range(99) < ev_rate;
    if ($urandom_range(15) == 0) e.locked = 1'($urandom);
    if ($urandom_range(15) == 0) e.inverted = 1'($urandom);
    if ($urandom_range(7) == 0) e.mfc = 16'($urandom);
    if ($urandom_range(7) == 0) e.hdr_status = 8'($urandom);
    return e;
  endfunction

  // Blocking, so that a test taking over at the same falling edge always wins.
  always @(negedge clk) begin
    case (ev_mode)
      EV_RANDOM: ev = ev_random(ev);
      EV_FULL: begin
        for (int c = 0; c < COUNTERS; c++) ev = ev_set(ev, c, ev_enable[c] ? ev_max(c) : 0);
        ev.ho_frame = ho_frame_enable;
      end
      default:   ;
    endcase
  end

  // PRELOAD
  // Saturation needs billions of events, so the tests write a value near the maximum into
  // the counter flops and into the model at the same falling edge. Values only go up, and
  // a cycle passes first so that the counter assertions on a clear just before still hold.
  task automatic preload_counter(int c, bit [31:0] value);
    @(negedge clk);
    case (c)
      0: u_dut.g_cnt[0].u_cnt.count_r = value;
      1: u_dut.g_cnt[1].u_cnt.count_r = value;
      2: u_dut.g_cnt[2].u_cnt.count_r = value;
      3: u_dut.g_cnt[3].u_cnt.count_r = value;
      4: u_dut.g_cnt[4].u_cnt.count_r = value;
      5: u_dut.g_cnt[5].u_cnt.count_r = value;
      6: u_dut.g_cnt[6].u_cnt.count_r = value;
      7: u_dut.g_cnt[7].u_cnt.count_r = value;
      8: u_dut.g_cnt[8].u_cnt.count_r = value;
      9: u_dut.g_cnt[9].u_cnt.count_r = value;
      10: u_dut.g_cnt[10].u_cnt.count_r = value;
      11: u_dut.g_cnt[11].u_cnt.count_r = value;
      12: u_dut.g_cnt[12].u_cnt.count_r = value;
      13: u_dut.g_cnt[13].u_cnt.count_r = value;
      14: u_dut.g_cnt[14].u_cnt.count_r = value;
      15: u_dut.g_cnt[15].u_cnt.count_r = value;
      16: u_dut.g_cnt[16].u_cnt.count_r = value;
      17: u_dut.g_cnt[17].u_cnt.count_r = value;
      default: u_dut.g_cnt[18].u_cnt.count_r = value;
    endcase
    m_reg[R_CNT+c] = value;
  endtask

  task automatic preload_ber(bit [31:0] value);
    @(negedge clk);
    u_dut.u_ber.acc_r = value;
    ber_acc = value;
  endtask

  // RESET
  task automatic reset(int n);
    rst_n = 1'b0;
    bus_idle();
    cycles(n);
    rst_n = 1'b1;
  endtask

  task automatic check_reset_values(string what);
    for (int r = 0; r < NREGS; r++) expect_read(r, reg_reset[r], what);
  endtask

  // TEST: RESET
  task automatic test_reset();
    // setup phase in the first cycle after reset, then every reset value
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    expect_read(R_ID, reg_reset[R_ID], "first cycle after reset");
    check_reset_values("after reset");

    // reset in the middle of traffic, some with a transfer abandoned in its setup phase
    for (int trial = 0; trial < 16; trial++) begin
      ev_mode = EV_RANDOM;
      ev_rate = 60;
      for (int r = R_CTRL; r <= R_TX_STATUS; r++) apb_write(reg_addr[r], $urandom);
      apb_write(reg_addr[R_IRQ_ENABLE], $urandom);
      apb_write(reg_addr[R_BER_CFG], 0);
      cycles($urandom_range(40, 5));
      if (trial % 2) begin
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = reg_addr[R_CTRL+trial%5];
        pwdata = $urandom;
        pstrb = 4'hF;
        @(negedge clk);
      end
      rst_n = 1'b0;
      bus_idle();
      cycles(1 + trial % 3);
      if (trial % 4 < 2) begin
        ev_mode = EV_MANUAL;
        ev = '0;
      end
      rst_n = 1'b1;
      if (trial % 4 < 2) begin
        expect_read(R_CTRL, reg_reset[R_CTRL],
                    "access in the first cycle after a mid-traffic reset");
        check_reset_values("after a mid-traffic reset");
      end else begin
        // events keep coming, so only registers that inputs cannot reach are compared here
        expect_read(R_FR_CFG, reg_reset[R_FR_CFG], "first cycle after reset under traffic");
        read_all();
      end
    end

    // a master holding its access phase through reset sees one wait state after it
    ev_mode = EV_MANUAL;
    ev = '0;
    fork
      apb_write(reg_addr[R_TX_STATUS], 32'hC3);
      begin
        @(negedge clk);
        rst_n = 1'b0;
        cycles(2);
        rst_n = 1'b1;
      end
    join
    expect_read(R_TX_STATUS, 32'hC3, "write held across reset");
    check(cov_reset_wait > 0, "no access phase was held across reset");
    check(cov_first_cycle_access > 0, "no setup phase in the first cycle after reset");
  endtask

  // TEST: ACCESS
  task automatic test_access();
    int rw_regs[6] = '{R_CTRL, R_FR_CFG, R_REL_CFG, R_TX_STATUS, R_BER_CFG, R_IRQ_ENABLE};
    for (int i = 0; i < 6; i++) begin
      int r = rw_regs[i];
      bit [31:0] value = reg_reset[r];
      for (int strb = 0; strb < 16; strb++) begin
        repeat (3) begin
          bit [31:0] data = $urandom;
          bit [31:0] mask = strobe_mask(4'(strb)) & reg_fields[r];
          apb_write(reg_addr[r], data, 4'(strb));
          check(!last_err, $sformatf("write to %s flagged", reg_name[r]));
          value = (value & ~mask) | (data & mask);
          expect_read(r, value, "strobed write");
        end
      end
      // every field bit to one and to zero
      apb_write(reg_addr[r], MAX);
      expect_read(r, reg_fields[r], "all ones");
      apb_write(reg_addr[r], 0);
      expect_read(r, 0, "all zeros");
      apb_write(reg_addr[r], reg_reset[r]);
    end

    // back-to-back writes and reads
    for (int n = 0; n < 200; n++) begin
      int r = rw_regs[$urandom_range(5)];
      if ($urandom_range(1)) apb_write(reg_addr[r], $urandom, 4'($urandom));
      else read_all();
    end
  endtask

  // TEST: ERRORS
  task automatic test_errors();
    bit [31:0] data;
    ev_mode = EV_RANDOM;
    ev_rate = 20;
    for (int r = R_CTRL; r <= R_BER_CFG; r++) apb_write(reg_addr[r], $urandom);
    apb_write(reg_addr[R_IRQ_ENABLE], $urandom);

    // every word address and some unaligned ones
    for (int a = 0; a < 4096; a += 4) begin
      int r = map_index(12'(a));
      bit [11:0] unaligned = 12'(a + 1 + $urandom_range(2));
      if (r < 0) begin
        apb_read(12'(a), data);
        check(last_err && data == 0, $sformatf("read of unmapped 0x%03h", a));
        apb_write(12'(a), $urandom, 4'($urandom));
        check(last_err, $sformatf("write to unmapped 0x%03h", a));
      end else begin
        apb_read(12'(a), data);
        check(!last_err, $sformatf("read of %s flagged", reg_name[r]));
        if (reg_access[r] == RO) begin
          apb_write(12'(a), $urandom, 4'($urandom));
          check(last_err, $sformatf("write to read-only %s not flagged", reg_name[r]));
        end
      end
      apb_read(unaligned, data);
      check(last_err && data == 0, $sformatf("read of unaligned 0x%03h", unaligned));
      apb_write(unaligned, $urandom, 4'($urandom));
      check(last_err, $sformatf("write to unaligned 0x%03h", unaligned));
    end
    ev_mode = EV_MANUAL;
    ev = ev_clear_counts(ev);
    cycles(3);
    read_all();
  endtask

  // TEST: COUNTERS
  task automatic clear_trial(int c, bit [31:0] early, bit [31:0] kept, bit [31:0] late);
    ev = ev_set(ev, c, early);
    @(negedge clk);
    fork
      apb_write(reg_addr[R_CNT+c], $urandom, 4'($urandom));
      begin
        ev = ev_set(ev, c, kept);
        @(negedge clk);
        ev = ev_set(ev, c, late);
        @(negedge clk);
        ev = ev_clear_counts(ev);
      end
    join
    cycles(2);
    expect_read(R_CNT + c, kept + late, "event in the clear cycle");
  endtask

  task automatic test_counters();
    bit [31:0] data;
    ev_mode = EV_MANUAL;
    ev = '0;
    for (int c = 0; c < COUNTERS; c++) begin
      bit [31:0] sum = 0;
      int r = R_CNT + c;

      // The length events also count in CNT_TX_LEN_ERR, so the counter starts from a clear.
      apb_write(reg_addr[r], 0);

      // multi-bit counts, one counter at a time, summed by the test
      for (int n = 0; n < 64; n++) begin
        bit [31:0] amount = (n % 4 == 0) ? ev_max(c) : $urandom_range(ev_max(c));
        ev = ev_set(ev, c, amount);
        sum += amount;
        @(negedge clk);
      end
      ev = ev_clear_counts(ev);
      cycles(2);
      expect_read(r, sum, "sum of events");

      // clear: an event in the cycle before the setup phase is cleared, one in the setup
      // phase is kept, one in the access phase lands after the clear
      clear_trial(c, ev_max(c), (ev_max(c) > 1) ? ev_max(c) - 1 : 1, (ev_max(c) > 2) ? 2 : 0);
      clear_trial(c, 1, 0, 1);
      clear_trial(c, 0, 1, 0);

      // saturation from just below the maximum, held while events continue
      apb_write(reg_addr[r], 0);
      preload_counter(c, MAX - 3 * ev_max(c) + 1);
      ev = ev_set(ev, c, ev_max(c));
      cycles(6);
      ev = ev_clear_counts(ev);
      cycles(2);
      expect_read(r, MAX, "saturated");
      apb_read(reg_addr[R_IRQ_STATUS], data);
      check(data[I_SATURATED], "SATURATED not set");
      apb_write(reg_addr[R_IRQ_STATUS], 32'(1 << I_SATURATED));

      // clear while saturated, with an event kept
      fork
        apb_write(reg_addr[r], 0);
        begin
          ev = ev_set(ev, c, 1);
          @(negedge clk);
          ev = ev_clear_counts(ev);
        end
      join
      cycles(2);
      expect_read(r, 1, "clear of a saturated counter");
      apb_write(reg_addr[r], 0);
    end

    // every counter at once at its full per-cycle count, with clears in between
    ev_mode = EV_FULL;
    for (int n = 0; n < 200; n++) begin
      int c = $urandom_range(COUNTERS - 1);
      if ($urandom_range(2) == 0) apb_write(reg_addr[R_CNT+c], $urandom);
      else apb_read(reg_addr[R_CNT+c], data);
    end
    ev_mode = EV_RANDOM;
    ev_rate = 50;
    for (int n = 0; n < 400; n++) begin
      int c = $urandom_range(COUNTERS - 1);
      if ($urandom_range(3) == 0) apb_write(reg_addr[R_CNT+c], $urandom);
      else apb_read(reg_addr[R_CNT+c], data);
    end
    for (int c = 0; c < COUNTERS; c++) begin
      check(cov_clear_kept[c] > 0, $sformatf("%s: no clear met an event", reg_name[R_CNT+c]));
      check(cov_saturated[c] > 0, $sformatf("%s: never saturated", reg_name[R_CNT+c]));
    end
  endtask

  // TEST: INTERRUPTS
  task automatic fire(int b);
    case (b)
      I_LOCK: ev.lock = 1'b1;
      I_LOSS: ev.loss = 1'b1;
      I_SLIP: ev.slip = 1'b1;
      I_UNCORR: ev.uncorr = 1'b1;
      I_DROP: ev.drop = 1'b1;
      I_CHK_FAIL: ev.chk_fail = 1'b1;
      I_MFC_JUMP: ev.mfc_jump = 1'b1;
      I_OVERLOAD: begin
        if ($urandom_range(1)) ev.refused = 4'($urandom_range(15, 1));
        else ev.unreplayed = 1'b1;
      end
      I_TX_LEN: begin
        if ($urandom_range(1)) ev.tx_short = 1'b1;
        else ev.tx_long = 1'b1;
      end
      I_BER_DONE: ev.ho_frame = 1'b1;
      default: ;
    endcase
  endtask

  task automatic fire_once(int b);
    if (b == I_SATURATED) begin
      preload_counter(C_VETO, MAX - 1);
      ev.veto = 4'd1;
      @(negedge clk);
      ev = ev_clear_counts(ev);
      apb_write(reg_addr[R_CNT+C_VETO], 0);
    end else begin
      fire(b);
      @(negedge clk);
      ev = ev_clear_counts(ev);
    end
  endtask

  task automatic test_irq();
    bit [31:0] data;
    ev_mode = EV_MANUAL;
    ev = '0;
    apb_write(reg_addr[R_BER_CFG], 0);

    for (int b = 0; b < IRQS; b++) begin
      // set while disabled, then enabled, then W1C with the other bytes strobed only
      apb_write(reg_addr[R_IRQ_ENABLE], MAX & ~(1 << b));
      fire_once(b);
      cycles(3);
      check(irq === 1'b0, $sformatf("o_irq with bit %0d disabled", b));
      expect_read(R_IRQ_STATUS, 32'(1 << b), "source alone");
      apb_write(reg_addr[R_IRQ_ENABLE], 32'(1 << b));
      check(irq === 1'b1, $sformatf("o_irq with bit %0d enabled", b));
      apb_write(reg_addr[R_IRQ_STATUS], 32'(1 << b), ~strobe_lane(b));
      expect_read(R_IRQ_STATUS, 32'(1 << b), "W1C without its strobe");
      apb_write(reg_addr[R_IRQ_STATUS], ~32'(1 << b));
      expect_read(R_IRQ_STATUS, 32'(1 << b), "W1C of other bits");

      // W1C in the cycle its source lands again: the bit stays. BER_DONE lands a cycle
      // later than the other sources, so it fires a cycle earlier.
      if (b == I_BER_DONE) begin
        fire(b);
        @(negedge clk);
        ev = ev_clear_counts(ev);
        apb_write(reg_addr[R_IRQ_STATUS], 32'(1 << b));
      end else if (b != I_SATURATED) begin
        fork
          apb_write(reg_addr[R_IRQ_STATUS], 32'(1 << b));
          begin
            fire(b);
            @(negedge clk);
            ev = ev_clear_counts(ev);
          end
        join
      end
      if (b != I_SATURATED) begin
        expect_read(R_IRQ_STATUS, 32'(1 << b), "W1C and source together");
        check(irq === 1'b1, "o_irq after W1C met its source");

        // a source landing in the setup phase is cleared
        fire(b);
        @(negedge clk);
        ev = ev_clear_counts(ev);
        if (b == I_BER_DONE) @(negedge clk);
        apb_write(reg_addr[R_IRQ_STATUS], 32'(1 << b));
      end else begin
        apb_write(reg_addr[R_IRQ_STATUS], 32'(1 << b));
      end
      expect_read(R_IRQ_STATUS, 0, "W1C");
      check(irq === 1'b0, "o_irq after W1C");
    end

    // random sources, enables and clears
    ev_mode = EV_RANDOM;
    ev_rate = 5;
    for (int n = 0; n < 600; n++) begin
      case ($urandom_range(
          3
      ))
        0: apb_write(reg_addr[R_IRQ_ENABLE], $urandom, 4'($urandom));
        1: apb_write(reg_addr[R_IRQ_STATUS], $urandom, 4'($urandom));
        2: apb_read(reg_addr[R_IRQ_STATUS], data);
        default: cycles($urandom_range(5));
      endcase
    end
    for (int b = 0; b < IRQS; b++) begin
      check(cov_irq_set[b] > 0, $sformatf("interrupt %0d never set", b));
      if (b != I_SATURATED)
        check(cov_w1c_kept[b] > 0, $sformatf("interrupt %0d: W1C never met its source", b));
    end
  endtask

  function automatic bit [3:0] strobe_lane(int b);
    return 4'(1 << (b / 8));
  endfunction

  // TEST: BER WINDOW
  task automatic test_ber();
    bit [31:0] data;
    bit [31:0] sum;
    ev_mode = EV_MANUAL;
    ev = '0;

    // K = 2 by hand: corrections from the cycle after one closing frame to the next one
    apb_write(reg_addr[R_BER_CFG], 2);
    sum = 0;
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < 6; t++) begin
        ev.inner = 11'($urandom_range(1024));
        ev.flips = 5'($urandom_range(30));
        ev.outer = 7'($urandom_range(64));
        ev.frame_out = t == 2;
        ev.ho_frame = t == 5;
        sum += 32'(ev.inner) + 32'(ev.flips) + 32'(ev.outer);
        @(negedge clk);
      end
    end
    ev = ev_clear_counts(ev);
    cycles(3);
    expect_read(R_BER_COUNT, sum, "hand-summed window");
    expect_read(R_BER_STATUS, 32'h0001_0102, "status after one window");

    // windows of several lengths under random traffic
    ev_mode = EV_RANDOM;
    ev_enable = '0;
    ev_enable[C_INNER] = 1'b1;
    ev_enable[C_FLIPS] = 1'b1;
    ev_enable[C_OUTER] = 1'b1;
    ev_enable[C_FRAME_OUT] = 1'b1;
    for (int k = 0; k < 6; k++) begin
      apb_write(reg_addr[R_BER_CFG], k);
      repeat (40) begin
        apb_read(reg_addr[R_BER_STATUS], data);
        apb_read(reg_addr[R_BER_COUNT], data);
      end
    end

    // restart in the cycle a frame lands, with K = 0 and K = 1
    ev_mode = EV_MANUAL;
    ev = ev_clear_counts(ev);
    for (int k = 0; k < 2; k++) begin
      repeat (4) begin
        ev.inner = 11'd100;
        ev.ho_frame = 1'b1;
        @(negedge clk);
        ev = ev_clear_counts(ev);
        apb_write(reg_addr[R_BER_CFG], k);
        cycles(2);
        read_all();
      end
    end

    // one window of 2^15 frames
    apb_write(reg_addr[R_BER_CFG], 15);
    ev_mode = EV_FULL;
    cycles(32800);
    apb_read(reg_addr[R_BER_STATUS], data);
    check(data[3:0] == 15 && data[8], "K = 15 window");
    ev_mode = EV_RANDOM;
    ev_rate = 30;

    // window counter wraps at 256, and the total saturates
    apb_write(reg_addr[R_BER_CFG], 0);
    cycles(2000);
    read_all();
    ev_mode = EV_MANUAL;
    ev = ev_clear_counts(ev);
    apb_write(reg_addr[R_BER_CFG], 3);
    preload_ber(MAX - 4000);
    ev.inner = 11'd2047;
    ev.flips = 5'd31;
    ev.outer = 7'd127;
    cycles(4);
    repeat (8) begin
      ev.ho_frame = 1'b1;
      @(negedge clk);
    end
    ev = ev_clear_counts(ev);
    cycles(3);
    expect_read(R_BER_COUNT, MAX, "saturated window");
    read_all();

    check(cov_ber_restart_frame > 0, "no restart met a frame");
    check(cov_ber_restart_close > 0, "no restart closed a K = 0 window");
    check(cov_ber_saturated > 0, "no window saturated");
    check(cov_ber_wrap > 0, $sformatf("WINDOWS never wrapped in %0d windows", cov_ber_windows));
  endtask

  // TEST: RANDOM
  task automatic test_random(int transfers);
    bit [31:0] data;
    ev_mode = EV_RANDOM;
    for (int n = 0; n < transfers; n++) begin
      int pick = $urandom_range(99);
      bit [11:0] addr;
      if (pick < 80) addr = reg_addr[$urandom_range(NREGS-1)];
      else if (pick < 90) addr = 12'($urandom) & 12'hFFC;
      else addr = 12'($urandom);
      if (addr == reg_addr[R_BER_CFG] && $urandom_range(1)) begin
        apb_write(addr, $urandom_range(3));
      end else if ($urandom_range(2) == 0) begin
        apb_write(addr, $urandom, 4'($urandom));
      end else begin
        apb_read(addr, data);
      end
      if ($urandom_range(15) == 0) ev_rate = $urandom_range(100);
      if ($urandom_range(63) == 0) cycles($urandom_range(20));
      if ($urandom_range(255) == 0) begin
        int c = $urandom_range(COUNTERS - 1);
        if (m_reg[R_CNT+c] < MAX - 10000) preload_counter(c, MAX - 5000);
      end
      if ($urandom_range(1999) == 0) reset($urandom_range(3, 1));
    end
  endtask

  // MAIN
  initial begin
    string name;
    map_init();
    if (!$value$plusargs("CASE=%s", name)) name = "random";
    bus_idle();
    rst_n = 1'b0;
    cycles(4);
    rst_n = 1'b1;
    cycles(2);

    case (name)
      "reset": test_reset();
      "access": test_access();
      "errors": test_errors();
      "counters": test_counters();
      "irq": test_irq();
      "ber": test_ber();
      "random": test_random(50000);
      default: $fatal(1, "unknown case %s", name);
    endcase

    ev_mode = EV_MANUAL;
    ev = '0;
    cycles(4);
    read_all();
    cycles(2);

    if (completions < 20) begin
      $error("only %0d transfers completed", completions);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("TEST PASSED regs-%s: %0d checks, %0d transfers (%0d with PSLVERR), %0d cycles", name,
             checks, completions, cov_errors, cycle);
    $finish;
  end

endmodule
