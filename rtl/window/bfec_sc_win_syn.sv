// Syndrome store of the staircase window: seven slots of 512 codes, banked 32 ways in flops.
module bfec_sc_win_syn
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // decoder reads, one code per decoder
    input logic [DEC_LANES-1:0][LANE_CODES-1:0] i_rd_valid,
    input slot_t [DEC_LANES-1:0][LANE_CODES-1:0] i_rd_slot,
    input code_t [DEC_LANES-1:0][LANE_CODES-1:0] i_rd_code,
    output logic [DECODERS-1:0] o_dec_valid,  // two cycles after the read
    output syn_t [DECODERS-1:0] o_dec_syn,

    // delta port, one queue head per bank
    input dq_entry_t [BANKS-1:0] i_dq_wr,

    // handoff port
    input  logic                          i_csyn_valid,
    input  col_syn_t                      i_csyn,
    input  slot_t                         i_csyn_slot,
    input  logic     [ROWS_PER_CYCLE-1:0] i_rsyn_valid,
    input  row_syn_t [ROWS_PER_CYCLE-1:0] i_rsyn,
    input  slot_t                         i_rsyn_slot,
    output logic                          o_row_held,

    // drain: read a row-code pair and release it
    input  logic                       i_dr_valid,
    input  slot_t                      i_dr_slot,
    input  logic  [         ROW_W-2:0] i_dr_pair,
    output syn_t  [ROWS_PER_CYCLE-1:0] o_dr_syn
);

  // STORAGE
  // An entry with a clear flag reads as zero, so releasing a slot only clears flags.
  syn_t [WIN_SLOTS-1:0][BANKS-1:0][ENTRIES-1:0] data_r;  // flops, not a memory
  logic [WIN_SLOTS-1:0][BANKS-1:0][ENTRIES-1:0] flag_r;

  // HANDOFF PORT
  // Column groups take the port. A row syndrome that meets a group of the same slot and bank
  // waits in its bank's holding register.
  typedef struct packed {
    logic valid;
    slot_t slot;
    logic [ENTRY_W-1:0] entry;
    syn_t value;
  } row_wr_t;

  row_wr_t [BANKS-1:0] hold_r;
  row_wr_t [BANKS-1:0] row_in;
  row_wr_t [BANKS-1:0] row_req;
  logic [BANKS-1:0] row_go;
  logic [WIN_SLOTS-1:0][BANKS-1:0] h_we;
  logic [WIN_SLOTS-1:0][BANKS-1:0][ENTRY_W-1:0] h_entry;
  syn_t [WIN_SLOTS-1:0][BANKS-1:0] h_value;

  always_comb begin
    row_in = '0;
    for (int w = 0; w < ROWS_PER_CYCLE; w++) begin
      if (i_rsyn_valid[w]) begin
        row_in[i_rsyn[w].row[BANK_W-1:0]].valid = 1'b1;
        row_in[i_rsyn[w].row[BANK_W-1:0]].slot  = i_rsyn_slot;
        row_in[i_rsyn[w].row[BANK_W-1:0]].entry = i_rsyn[w].row[ROW_W-1:BANK_W];
        row_in[i_rsyn[w].row[BANK_W-1:0]].value = i_rsyn[w].syn;
      end
    end

    h_we = '0;
    h_entry = '0;
    h_value = '0;
    for (int b = 0; b < BANKS; b++) begin
      row_req[b] = hold_r[b].valid ? hold_r[b] : row_in[b];
      row_go[b]  = row_req[b].valid && !(i_csyn_valid && i_csyn_slot == row_req[b].slot);
      if (i_csyn_valid) begin
        h_we[i_csyn_slot][b] = 1'b1;
        h_entry[i_csyn_slot][b] = i_csyn.group;
        h_value[i_csyn_slot][b] = i_csyn.syn[b];
      end
      if (row_go[b]) begin
        h_we[row_req[b].slot][b] = 1'b1;
        h_entry[row_req[b].slot][b] = row_req[b].entry;
        h_value[row_req[b].slot][b] = row_req[b].value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (hold_r[b].valid) begin
          if (row_go[b]) hold_r[b] <= row_in[b];
        end else if (!row_go[b]) begin
          hold_r[b] <= row_in[b];
        end
      end
    end
  end

  always_comb begin
    o_row_held = 1'b0;
    for (int b = 0; b < BANKS; b++) o_row_held |= hold_r[b].valid;
  end

  // ENTRY UPDATE
  logic [BANKS-1:0][ENTRIES-1:0] dr_clear;

  always_comb begin
    dr_clear = '0;
    if (i_dr_valid) begin
      for (int w = 0; w < ROWS_PER_CYCLE; w++) begin
        dr_clear[{i_dr_pair[BANK_W-2:0], 1'(w)}][i_dr_pair[ROW_W-2:BANK_W-1]] = 1'b1;
      end
    end
  end

  // Both write ports XOR into their entry; when they meet on one entry it takes both deltas.
  always_ff @(posedge i_clk) begin
    for (int x = 0; x < WIN_SLOTS; x++) begin
      for (int b = 0; b < BANKS; b++) begin
        logic q_we;
        logic [ENTRY_W-1:0] qe;
        logic [ENTRY_W-1:0] he;
        syn_t q_base;
        syn_t h_base;
        q_we = i_dq_wr[b].valid && i_dq_wr[b].slot == slot_t'(x);
        qe = i_dq_wr[b].entry;
        he = h_entry[x][b];
        q_base = flag_r[x][b][qe] ? data_r[x][b][qe] : '0;
        h_base = flag_r[x][b][he] ? data_r[x][b][he] : '0;
        if (q_we && h_we[x][b] && qe == he) begin
          data_r[x][b][qe] <= q_base ^ i_dq_wr[b].value ^ h_value[x][b];
        end else begin
          if (q_we) data_r[x][b][qe] <= q_base ^ i_dq_wr[b].value;
          if (h_we[x][b]) data_r[x][b][he] <= h_base ^ h_value[x][b];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r <= '0;
    end else begin
      for (int x = 0; x < WIN_SLOTS; x++) begin
        for (int b = 0; b < BANKS; b++) begin
          if (i_dr_valid && i_dr_slot == slot_t'(x)) flag_r[x][b] <= flag_r[x][b] & ~dr_clear[b];
          if (i_dq_wr[b].valid && i_dq_wr[b].slot == slot_t'(x))
            flag_r[x][b][i_dq_wr[b].entry] <= 1'b1;
          if (h_we[x][b]) flag_r[x][b][h_entry[x][b]] <= 1'b1;
        end
      end
    end
  end

  // READ PORTS
  // Each slot and bank has one read address, taken by the lane or the drain that reads it.
  logic [DEC_LANES-1:0][BANKS-1:0] lane_rd;
  slot_t [DEC_LANES-1:0][BANKS-1:0] lane_slot;
  logic [DEC_LANES-1:0][BANKS-1:0][ENTRY_W-1:0] lane_entry;
  logic [WIN_SLOTS-1:0][BANKS-1:0][ENTRY_W-1:0] rd_addr;
  syn_t [WIN_SLOTS-1:0][BANKS-1:0] rd_data;

  always_comb begin
    lane_rd = '0;
    lane_slot = '0;
    lane_entry = '0;
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int m = 0; m < LANE_CODES; m++) begin
        if (i_rd_valid[l][m]) begin
          lane_rd[l][i_rd_code[l][m][BANK_W-1:0]] = 1'b1;
          lane_slot[l][i_rd_code[l][m][BANK_W-1:0]] = i_rd_slot[l][m];
          lane_entry[l][i_rd_code[l][m][BANK_W-1:0]] = i_rd_code[l][m][CODE_W-1:BANK_W];
        end
      end
    end

    rd_addr = '0;
    for (int x = 0; x < WIN_SLOTS; x++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_dr_valid && i_dr_slot == slot_t'(x)) rd_addr[x][b] = i_dr_pair[ROW_W-2:BANK_W-1];
        for (int l = 0; l < DEC_LANES; l++) begin
          if (lane_rd[l][b] && lane_slot[l][b] == slot_t'(x)) rd_addr[x][b] = lane_entry[l][b];
        end
      end
    end

    for (int x = 0; x < WIN_SLOTS; x++) begin
      for (int b = 0; b < BANKS; b++) begin
        rd_data[x][b] = flag_r[x][b][rd_addr[x][b]] ? data_r[x][b][rd_addr[x][b]] : '0;
      end
    end
  end

  // LANE BUSES AND DECODER INPUTS
  syn_t [DEC_LANES-1:0][BANKS-1:0] bus_r;
  logic [DEC_LANES-1:0][LANE_CODES-1:0] sel_valid_r;
  logic [DEC_LANES-1:0][LANE_CODES-1:0][BANK_W-1:0] sel_bank_r;
  logic [DECODERS-1:0] dec_valid_r;
  syn_t [DECODERS-1:0] dec_syn_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int x = 0; x < WIN_SLOTS; x++) begin
          if (lane_rd[l][b] && lane_slot[l][b] == slot_t'(x)) bus_r[l][b] <= rd_data[x][b];
        end
      end
      for (int m = 0; m < LANE_CODES; m++) begin
        sel_bank_r[l][m] <= i_rd_code[l][m][BANK_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= '0;
      dec_valid_r <= '0;
    end else begin
      sel_valid_r <= i_rd_valid;
      dec_valid_r <= {sel_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < DEC_LANES; l++) begin
      for (int m = 0; m < LANE_CODES; m++) begin
        if (sel_valid_r[l][m]) dec_syn_r[LANE_CODES*l+m] <= bus_r[l][sel_bank_r[l][m]];
      end
    end
  end

  assign o_dec_valid = dec_valid_r;
  assign o_dec_syn   = dec_syn_r;

  // DRAIN READ
  always_comb begin
    for (int w = 0; w < ROWS_PER_CYCLE; w++) begin
      o_dr_syn[w] = '0;
      for (int x = 0; x < WIN_SLOTS; x++) begin
        if (i_dr_slot == slot_t'(x)) o_dr_syn[w] = rd_data[x][{i_dr_pair[BANK_W-2:0], 1'(w)}];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BANKS-1:0] hold_overrun;
  always_comb begin
    for (int b = 0; b < BANKS; b++)
    hold_overrun[b] = hold_r[b].valid && !row_go[b] && row_in[b].valid;
  end

  a_hold_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_overrun == '0)
  else $error("row syndrome lost behind a held row");

  a_lane_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lane_rd[0] & lane_rd[1]) == '0 || (i_rd_slot[0][0] != i_rd_slot[1][0]))
  else $error("both lanes read one slot");

  a_drain_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dr_valid |-> !(i_csyn_valid && i_csyn_slot == i_dr_slot))
  else $error("column syndromes written into a slot being drained");
`endif

endmodule
