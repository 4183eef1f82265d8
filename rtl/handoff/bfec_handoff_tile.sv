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
  logic      [PAIR_W-1:0] pair;
  row_pair_t              skew_hard;
  row_pair_t              skew_rel;

  assign tile_row = i_word[WORD_IDX_W-1-:TILE_W];
  assign pair     = i_word[PAIR_W-1:0];

  always_comb begin
    for (int i = 0; i < ROWS_PER_CYCLE; i++) begin
      skew_hard[i] = skew(i_hard[i], tile_row);
      skew_rel[i]  = skew(i_rel[i], tile_row);
    end
  end

  // STAGING
  // The data plane keeps 14 rows and the reliability plane all 16. The reliability plane
  // is loaded into the output register a cycle after the data plane, in the same edge at
  // which the next tile row's first pair overwrites rows 0 and 1.
  logic [DATA_ROWS-1:0][COLS-1:0] stage_data_r;
  logic [     TILE-1:0][COLS-1:0] stage_rel_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      if (i_valid && pair == PAIR_W'(p)) begin
        for (int i = 0; i < ROWS_PER_CYCLE; i++) begin
          stage_rel_r[ROWS_PER_CYCLE*p+i] <= skew_rel[i];
          if (p < PAIRS - 1) stage_data_r[ROWS_PER_CYCLE*p+i] <= skew_hard[i];
        end
      end
    end
  end

  // TILE WRITES
  // The output is registered. A plane choice behind the port put a select with 8,192 loads
  // on the output path.
  logic                             data_phase;
  logic                             rel_phase_r;
  logic [TILE_W-1:0]                rel_tile_row_r;
  logic [ BANKS-1:0][TILE_BITS-1:0] data_plane;

  assign data_phase = i_valid && pair == PAIR_W'(PAIRS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_phase_r <= 1'b0;
      o_valid     <= 1'b0;
    end else begin
      rel_phase_r <= data_phase;
      o_valid     <= data_phase || rel_phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_phase) rel_tile_row_r <= tile_row;
  end

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    for (genvar y = 0; y < TILE; y++) begin : g_row
      if (y < DATA_ROWS) begin : g_staged
        assign data_plane[k][TILE*y+:TILE] = stage_data_r[y][TILE*k+:TILE];
      end else begin : g_direct
        assign data_plane[k][TILE*y+:TILE] = skew_hard[y-DATA_ROWS][TILE*k+:TILE];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_phase) begin
      o_tile.rel      <= 1'b0;
      o_tile.tile_row <= tile_row;
      o_tile.bank     <= data_plane;
    end else if (rel_phase_r) begin
      o_tile.rel      <= 1'b1;
      o_tile.tile_row <= rel_tile_row_r;
      for (int k = 0; k < BANKS; k++) begin
        for (int y = 0; y < TILE; y++) o_tile.bank[k][TILE*y+:TILE] <= stage_rel_r[y][TILE*k+:TILE];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_planes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(data_phase && rel_phase_r))
  else $error("data and reliability planes in one cycle");
`endif

endmodule
