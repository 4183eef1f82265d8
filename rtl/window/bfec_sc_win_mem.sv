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
    input logic [WIN_SLOTS-1:0][DEC_LANES-1:0][SIDES-1:0] i_rmw_hit,  // lane and side of each slot
    input logic [TILE_W-1:0] i_rmw_s,
    input flip_code_t [DEC_LANES-1:0][STRIPE_CODES-1:0] i_rmw_codes,

    // drain read of one tile row, visible on o_dr_tiles in the next cycle
    input  logic                              i_dr_rd,
    input  slot_t                             i_dr_slot,
    input  logic  [TILE_W-1:0]                i_dr_row,
    output logic  [ BANKS-1:0][TILE_BITS-1:0] o_dr_tiles
);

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

  // FLIP MASKS
  logic [DEC_LANES-1:0][SIDES-1:0][BANKS-1:0] rmw_read;
  logic [DEC_LANES-1:0][SIDES-1:0][BANKS-1:0] rmw_write;
  logic [DEC_LANES-1:0][SIDES-1:0][BANKS-1:0][TILE_BITS-1:0] rmw_mask;

  for (genvar l = 0; l < DEC_LANES; l++) begin : g_flip
    bfec_sc_win_flip u_flip (
        .i_codes(i_rmw_codes[l]),
        .o_read (rmw_read[l]),
        .o_write(rmw_write[l]),
        .o_mask (rmw_mask[l])
    );
  end

  // ACCESS SCHEDULE
  // At most one access reaches a macro in a cycle, so the address and write data take the flip
  // access as their default and the flip decode drives only the enables. A macro that does not
  // write ignores its write data.
  always_comb begin
    for (int x = 0; x < WIN_SLOTS; x++) begin
      for (int b = 0; b < BANKS; b++) begin
        logic [TILE_BITS-1:0] flips;
        logic rmw_side;
        flips = '0;
        rmw_side = 1'b0;
        ce[x][b] = 1'b0;
        we[x][b] = 1'b0;
        users[x][b] = '0;

        // flip read and write
        for (int l = 0; l < DEC_LANES; l++) begin
          for (int side = 0; side < SIDES; side++) begin
            if (i_rmw_hit[x][l][side]) begin
              flips |= rmw_mask[l][side][b];
              if (side == 1) rmw_side = 1'b1;
              if (i_rmw_rd && rmw_read[l][side][b]) begin
                ce[x][b] = 1'b1;
                users[x][b] += 3'd1;
              end
              if (i_rmw_wr && rmw_write[l][side][b]) begin
                ce[x][b] = 1'b1;
                we[x][b] = 1'b1;
                users[x][b] += 3'd1;
              end
            end
          end
        end
        addr[x][b]  = {1'b0, tile_addr(rmw_side, BANK_W'(b), i_rmw_s)};
        wdata[x][b] = rdata[x][b] ^ flips;

        // reliability read
        for (int l = 0; l < DEC_LANES; l++) begin
          for (int side = 0; side < SIDES; side++) begin
            slot_t rel_slot;
            rel_slot = side == 0 ? i_rel_lane[l].row_slot : i_rel_lane[l].col_slot;
            if (i_rel_rd && i_rel_lane[l].active && rel_slot == slot_t'(x)) begin
              ce[x][b]   = 1'b1;
              addr[x][b] = {1'b1, tile_addr(1'(side), BANK_W'(b), i_rel_lane[l].s)};
              users[x][b] += 3'd1;
            end
          end
        end

        // drain read
        if (i_dr_rd && i_dr_slot == slot_t'(x)) begin
          ce[x][b]   = 1'b1;
          addr[x][b] = {1'b0, i_dr_row};
          users[x][b] += 3'd1;
        end

        // handoff write
        if (i_fill_valid && i_fill_slot == slot_t'(x)) begin
          ce[x][b] = 1'b1;
          we[x][b] = 1'b1;
          addr[x][b] = {i_fill.rel, i_fill.tile_row};
          wdata[x][b] = i_fill.bank[b];
          users[x][b] += 3'd1;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_rel_lane, i_rmw_hit, i_rmw_s}
  ))
  else $error("lane fields unknown");

  // One lane and side per slot
  logic [WIN_SLOTS-1:0] hit_shared;
  always_comb begin
    for (int x = 0; x < WIN_SLOTS; x++) hit_shared[x] = !$onehot0(i_rmw_hit[x]);
  end

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rmw_rd || i_rmw_wr) |-> hit_shared == '0)
  else $error("two lanes or sides own one slot in a data-plane access");
`endif

endmodule
