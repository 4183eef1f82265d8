// Block memory of the staircase window: seven slots of 32 one-port macros and their schedule.
module bfec_sc_win_mem
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // handoff tile writes into the filling slot
    input logic     i_fill_valid,
    input tile_wr_t i_fill,
    input slot_t    i_fill_slot,

    // reliability read of a stripe, planes visible on o_rel_* in the next cycle
    input logic i_rel_rd,
    input lane_access_t [DEC_LANES-1:0] i_rel_lane,
    output logic [DEC_LANES-1:0][BANKS-1:0][TILE_BITS-1:0] o_rel_row,
    output logic [DEC_LANES-1:0][BANKS-1:0][TILE_BITS-1:0] o_rel_col,

    // data-plane read and, one cycle later, write of a stripe's flipped tiles
    input logic i_rmw_rd,
    input logic i_rmw_wr,
    input lane_access_t [DEC_LANES-1:0] i_rmw_lane,
    input logic [DEC_LANES-1:0][BANKS-1:0] i_row_read,
    input logic [DEC_LANES-1:0][BANKS-1:0] i_col_read,
    input logic [DEC_LANES-1:0][BANKS-1:0][TILE_BITS-1:0] i_row_mask,
    input logic [DEC_LANES-1:0][BANKS-1:0][TILE_BITS-1:0] i_col_mask,

    // drain read of one tile row, visible on o_dr_tiles in the next cycle
    input  logic                              i_dr_rd,
    input  slot_t                             i_dr_slot,
    input  logic  [TILE_W-1:0]                i_dr_row,
    output logic  [ BANKS-1:0][TILE_BITS-1:0] o_dr_tiles
);

  localparam int unsigned SIDES = 2;  // 0 row tiles of B(i), 1 column tiles of B(i-1)

  logic [WIN_SLOTS-1:0][BANKS-1:0] ce;
  logic [WIN_SLOTS-1:0][BANKS-1:0] we;
  logic [WIN_SLOTS-1:0][BANKS-1:0][TILE_ADDR_W-1:0] addr;
  logic [WIN_SLOTS-1:0][BANKS-1:0][TILE_BITS-1:0] wdata;
  logic [WIN_SLOTS-1:0][BANKS-1:0][TILE_BITS-1:0] rdata;
  logic [WIN_SLOTS-1:0][BANKS-1:0][2:0] users;  // accesses asked of one macro, must stay below 2

  // Tile address of bank b in a stripe: row tiles (s, C) all sit at s, column tiles (R, s)
  // sit at R = b - s.
  function automatic logic [TILE_W-1:0] tile_addr(input logic side, input logic [BANK_W-1:0] b,
                                                  input logic [TILE_W-1:0] s);
    return side ? b - s : s;
  endfunction

  // ACCESS SCHEDULE
  always_comb begin
    for (int x = 0; x < WIN_SLOTS; x++) begin
      for (int b = 0; b < BANKS; b++) begin
        ce[x][b] = 1'b0;
        we[x][b] = 1'b0;
        addr[x][b] = '0;
        wdata[x][b] = '0;
        users[x][b] = '0;
        if (i_fill_valid && i_fill_slot == slot_t'(x)) begin
          ce[x][b] = 1'b1;
          we[x][b] = 1'b1;
          addr[x][b] = {i_fill.rel, i_fill.tile_row};
          wdata[x][b] = i_fill.bank[b];
          users[x][b] += 3'd1;
        end
        if (i_dr_rd && i_dr_slot == slot_t'(x)) begin
          ce[x][b]   = 1'b1;
          addr[x][b] = {1'b0, i_dr_row};
          users[x][b] += 3'd1;
        end
        for (int l = 0; l < DEC_LANES; l++) begin
          for (int side = 0; side < SIDES; side++) begin
            logic [TILE_BITS-1:0] mask;
            logic tile_read;
            slot_t rel_slot;
            slot_t rmw_slot;
            mask = side == 0 ? i_row_mask[l][b] : i_col_mask[l][b];
            tile_read = side == 0 ? i_row_read[l][b] : i_col_read[l][b];
            rel_slot = side == 0 ? i_rel_lane[l].row_slot : i_rel_lane[l].col_slot;
            rmw_slot = side == 0 ? i_rmw_lane[l].row_slot : i_rmw_lane[l].col_slot;
            if (i_rel_rd && i_rel_lane[l].active && rel_slot == slot_t'(x)) begin
              ce[x][b]   = 1'b1;
              addr[x][b] = {1'b1, tile_addr(1'(side), BANK_W'(b), i_rel_lane[l].s)};
              users[x][b] += 3'd1;
            end
            if (i_rmw_lane[l].active && rmw_slot == slot_t'(x)) begin
              if (i_rmw_rd && tile_read) begin
                ce[x][b]   = 1'b1;
                addr[x][b] = {1'b0, tile_addr(1'(side), BANK_W'(b), i_rmw_lane[l].s)};
                users[x][b] += 3'd1;
              end
              if (i_rmw_wr && mask != '0) begin
                ce[x][b] = 1'b1;
                we[x][b] = 1'b1;
                addr[x][b] = {1'b0, tile_addr(1'(side), BANK_W'(b), i_rmw_lane[l].s)};
                wdata[x][b] = rdata[x][b] ^ mask;
                users[x][b] += 3'd1;
              end
            end
          end
        end
      end
    end
  end

  // MACROS
  for (genvar x = 0; x < WIN_SLOTS; x++) begin : g_slot
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      bfec_ram_sp #(
          .DEPTH(2 * TILES),
          .WIDTH(TILE_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_ce   (ce[x][b]),
          .i_we   (we[x][b]),
          .i_addr (addr[x][b]),
          .i_wdata(wdata[x][b]),
          .o_rdata(rdata[x][b])
      );
    end
  end

  // READ BUSES
  // A macro holds its read data until its next read lands. The reliability lookup and the
  // drain use the data in the cycle after the read, before any later read of the same macro
  // lands, so the buses are taken straight from the macros.
  slot_t [DEC_LANES-1:0][SIDES-1:0] rel_slot_r;
  slot_t dr_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_slot_r <= '0;
      dr_slot_r  <= '0;
    end else begin
      if (i_rel_rd) begin
        for (int l = 0; l < DEC_LANES; l++) begin
          rel_slot_r[l][0] <= i_rel_lane[l].row_slot;
          rel_slot_r[l][1] <= i_rel_lane[l].col_slot;
        end
      end
      if (i_dr_rd) dr_slot_r <= i_dr_slot;
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      o_dr_tiles[b] = '0;
      for (int l = 0; l < DEC_LANES; l++) begin
        o_rel_row[l][b] = '0;
        o_rel_col[l][b] = '0;
      end
      for (int x = 0; x < WIN_SLOTS; x++) begin
        for (int l = 0; l < DEC_LANES; l++) begin
          if (rel_slot_r[l][0] == slot_t'(x)) o_rel_row[l][b] = rdata[x][b];
          if (rel_slot_r[l][1] == slot_t'(x)) o_rel_col[l][b] = rdata[x][b];
        end
        if (dr_slot_r == slot_t'(x)) o_dr_tiles[b] = rdata[x][b];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WIN_SLOTS-1:0][BANKS-1:0] clash;
  always_comb begin
    for (int x = 0; x < WIN_SLOTS; x++) begin
      for (int b = 0; b < BANKS; b++) clash[x][b] = users[x][b] > 3'd1;
    end
  end

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clash == '0)
  else $error("two accesses to one block-memory macro in one cycle");

  a_rmw_write_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmw_wr |-> $past(i_rmw_rd))
  else $error("data write without the read before it");

  // No lost tile write: every flip write goes to the tile read in the cycle before, so the
  // XOR lands on the current data of that tile.
  for (genvar x = 0; x < WIN_SLOTS; x++) begin : g_assert_slot
    for (genvar b = 0; b < BANKS; b++) begin : g_assert_bank
      a_flip_on_read_tile :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rmw_wr && we[x][b] && !(i_fill_valid && i_fill_slot == slot_t'(x))
          |-> $past(
          ce[x][b] && !we[x][b]
      ) && $past(
          addr[x][b]
      ) == addr[x][b])
      else $error("flip written to a tile that was not read just before");
    end
  end

  // Lane fields known
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rel_lane, i_rmw_lane}))
  else $error("lane fields unknown");
`endif

endmodule
