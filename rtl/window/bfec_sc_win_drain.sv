// Drain of the staircase window: final blocks out two rows a cycle with their row syndromes.
module bfec_sc_win_drain
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,  // drain of one block index begins
    input logic i_present,  // the block exists, otherwise only its syndromes are released
    input logic i_chk_skip,
    input slot_t i_slot,

    // block memory
    output logic                              o_mem_rd,
    output slot_t                             o_mem_slot,
    output logic  [TILE_W-1:0]                o_mem_row,
    input  logic  [ BANKS-1:0][TILE_BITS-1:0] i_mem_tiles,

    // syndrome store
    output logic                       o_syn_rd,
    output slot_t                      o_syn_slot,
    output logic  [         ROW_W-2:0] o_syn_pair,
    input  syn_t  [ROWS_PER_CYCLE-1:0] i_syn,

    output logic   o_drain_valid,
    output drain_t o_drain
);

  localparam int unsigned CNT_W = $clog2(DRAIN_CYCLES);
  localparam int unsigned SUB_W = $clog2(TILE / ROWS_PER_CYCLE);

  // Reads run on the count, the row buffer loads one cycle later and pair p leaves the buffer
  // two cycles after count p, so the next block can start while the last pairs still leave.
  typedef struct packed {
    logic valid;
    logic present;
    logic chk_skip;
    slot_t slot;
    logic [CNT_W-1:0] cnt;
  } step_t;

  step_t a_r;  // read stage
  step_t b_r;  // buffer load stage
  step_t c_r;  // output stage

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_r.valid <= 1'b0;
      b_r.valid <= 1'b0;
      c_r.valid <= 1'b0;
    end else begin
      if (i_start) begin
        a_r.valid <= 1'b1;
      end else if (a_r.valid && a_r.cnt == '1) begin
        a_r.valid <= 1'b0;
      end
      b_r.valid <= a_r.valid;
      c_r.valid <= b_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_r.present <= i_present;
      a_r.chk_skip <= i_chk_skip;
      a_r.slot <= i_slot;
      a_r.cnt <= '0;
    end else begin
      a_r.cnt <= a_r.cnt + 1'b1;
    end
    b_r.present <= a_r.present;
    b_r.chk_skip <= a_r.chk_skip;
    b_r.slot <= a_r.slot;
    b_r.cnt <= a_r.cnt;
    c_r.present <= b_r.present;
    c_r.chk_skip <= b_r.chk_skip;
    c_r.slot <= b_r.slot;
    c_r.cnt <= b_r.cnt;
  end

  // TILE ROW READS
  assign o_mem_rd   = a_r.valid && a_r.present && a_r.cnt[SUB_W-1:0] == '0;
  assign o_mem_slot = a_r.slot;
  assign o_mem_row  = a_r.cnt[CNT_W-1:SUB_W];

  // UNSKEW INTO THE ROW BUFFER
  // Tile (R, C) sits in bank (R + C) mod 32, so column block C of tile row R comes from
  // bank R + C.
  logic [TILE-1:0][COLS-1:0] rows_r;

  always_ff @(posedge i_clk) begin
    if (b_r.valid && b_r.present && b_r.cnt[SUB_W-1:0] == '0) begin
      for (int c = 0; c < TILES; c++) begin
        logic [BANK_W-1:0] bank;
        bank = BANK_W'(c) + b_r.cnt[CNT_W-1:SUB_W];
        for (int y = 0; y < TILE; y++) begin
          rows_r[y][TILE*c+:TILE] <= i_mem_tiles[bank][TILE*y+:TILE];
        end
      end
    end
  end

  // OUTPUT
  // The pair's syndromes are read, and released, in the cycle the pair leaves the buffer.
  logic [SUB_W-1:0] sub;

  assign sub = c_r.cnt[SUB_W-1:0];
  assign o_syn_rd = c_r.valid;
  assign o_syn_slot = c_r.slot;
  assign o_syn_pair = c_r.cnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drain_valid <= 1'b0;
    end else begin
      o_drain_valid <= c_r.valid && c_r.present;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_r.valid) begin
      o_drain.sob <= c_r.cnt == '0;
      o_drain.eob <= c_r.cnt == '1;
      o_drain.chk_skip <= c_r.chk_skip;
      o_drain.pair <= c_r.cnt;
      o_drain.row[0] <= rows_r[2*sub];
      o_drain.row[1] <= rows_r[2*sub+1];
      o_drain.syn <= i_syn;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !a_r.valid || a_r.cnt == '1)
  else $error("drain started while the previous one runs");
`endif

endmodule
