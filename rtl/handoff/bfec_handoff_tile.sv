// Tile-row staging and skewed writes of the data and reliability planes.
module bfec_handoff_tile
  import bfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                i_valid,
    input logic [    WORD_IDX_W-1:0]           i_word,
    input logic [ROWS_PER_CYCLE-1:0][COLS-1:0] i_hard,
    input logic [ROWS_PER_CYCLE-1:0][COLS-1:0] i_rel,

    output logic     o_valid,
    output tile_wr_t o_tile
);

  localparam int unsigned PAIRS = TILE / ROWS_PER_CYCLE;  // row pairs in a tile row
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned DATA_ROWS = TILE - ROWS_PER_CYCLE;  // the last pair bypasses staging

  typedef logic [ROWS_PER_CYCLE-1:0][COLS-1:0] row_pair_t;

  // Tile (R, C) lives in bank (R + C) mod 32. Rotating a row up by 16R bits moves the
  // 16 bits of tile column C into the segment of that bank.
  function automatic logic [COLS-1:0] skew(input logic [COLS-1:0] row,
                                           input logic [TILE_W-1:0] tile_row);
    logic [COLS-1:0] rotated;
    rotated = row;
    for (int b = 0; b < TILE_W; b++) begin
      if (tile_row[b]) rotated = (rotated << (TILE << b)) | (rotated >> (COLS - (TILE << b)));
    end
    return rotated;
  endfunction

  // SKEWED ROW PAIR
  logic      [TILE_W-1:0] tile_row;
  logic                   p1_valid_r;
  logic      [TILE_W-1:0] p1_tile_row_r;
  logic      [PAIR_W-1:0] p1_pair_r;
  row_pair_t              p1_hard_r;
  row_pair_t              p1_rel_r;

  assign tile_row = i_word[WORD_IDX_W-1-:TILE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p1_valid_r <= 1'b0;
    else p1_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      p1_tile_row_r <= tile_row;
      p1_pair_r     <= i_word[PAIR_W-1:0];
      for (int i = 0; i < ROWS_PER_CYCLE; i++) begin
        p1_hard_r[i] <= skew(i_hard[i], tile_row);
        p1_rel_r[i]  <= skew(i_rel[i], tile_row);
      end
    end
  end

  // STAGING
  // The data plane keeps 14 rows and the reliability plane all 16. The reliability plane
  // goes out a cycle after the data plane, before the next tile row's first pair leaves
  // the skew register and overwrites rows 0 and 1.
  logic [DATA_ROWS-1:0][COLS-1:0] stage_data_r;
  logic [     TILE-1:0][COLS-1:0] stage_rel_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      if (p1_valid_r && p1_pair_r == PAIR_W'(p)) begin
        for (int i = 0; i < ROWS_PER_CYCLE; i++) begin
          stage_rel_r[ROWS_PER_CYCLE*p+i] <= p1_rel_r[i];
          if (p < PAIRS - 1) stage_data_r[ROWS_PER_CYCLE*p+i] <= p1_hard_r[i];
        end
      end
    end
  end

  // TILE WRITES
  logic              data_phase;
  logic              rel_phase_r;
  logic [TILE_W-1:0] rel_tile_row_r;

  assign data_phase = p1_valid_r && p1_pair_r == PAIR_W'(PAIRS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rel_phase_r <= 1'b0;
    else rel_phase_r <= data_phase;
  end

  always_ff @(posedge i_clk) begin
    if (data_phase) rel_tile_row_r <= p1_tile_row_r;
  end

  assign o_valid = data_phase || rel_phase_r;
  assign o_tile.rel = rel_phase_r;
  assign o_tile.tile_row = rel_phase_r ? rel_tile_row_r : p1_tile_row_r;

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    for (genvar y = 0; y < TILE; y++) begin : g_row
      logic [TILE-1:0] data_bits;

      if (y < DATA_ROWS) begin : g_staged
        assign data_bits = stage_data_r[y][TILE*k+:TILE];
      end else begin : g_bypass
        assign data_bits = p1_hard_r[y-DATA_ROWS][TILE*k+:TILE];
      end

      assign o_tile.bank[k][TILE*y+:TILE] = rel_phase_r ? stage_rel_r[y][TILE*k+:TILE] : data_bits;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_planes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(data_phase && rel_phase_r))
  else $error("data and reliability planes in one cycle");
`endif

endmodule
