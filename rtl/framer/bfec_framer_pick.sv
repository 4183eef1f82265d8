// Lowest-offset hit for the hunt, and the test results at the recorded offset.
module bfec_framer_pick
  import bfec_pkg::*;
#(
    parameter int unsigned OFFSET_W = $clog2(LANES)
) (
    input logic       i_clk,
    input logic [1:0] i_enable, // a pair enters stage 1, stage 2

    input logic [LANES-1:0] i_hit_norm,
    input logic [LANES-1:0] i_hit_inv,
    input logic [OFFSET_W-1:0] i_offset,  // recorded offset

    output logic                o_hunt_hit,
    output logic                o_hunt_inv,
    output logic [OFFSET_W-1:0] o_hunt_offset,
    output logic                o_check_norm,
    output logic                o_check_inv
);

  localparam int unsigned IDX_W = 5;
  localparam int unsigned GROUP = 1 << IDX_W;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned GROUP_W = OFFSET_W - IDX_W;
  localparam int unsigned SCAN_W = 6;
  localparam int unsigned SCAN = 1 << SCAN_W;

  // Index of the lowest set bit, found by halving. An empty word gives all ones.
  function automatic logic [SCAN_W-1:0] lowest_set(input logic [SCAN-1:0] bits);
    logic [  SCAN-1:0] part;
    logic [SCAN_W-1:0] index;
    part = bits;
    for (int level = SCAN_W - 1; level >= 0; level--) begin
      index[level] = ~|(part & ((SCAN'(1) << (1 << level)) - SCAN'(1)));
      if (index[level]) part = part >> (1 << level);
    end
    return index;
  endfunction

  // STAGE 1: PER GROUP OF 32 OFFSETS
  logic [GROUPS-1:0][GROUP-1:0] group_norm;
  logic [GROUPS-1:0][GROUP-1:0] group_inv;
  logic [GROUPS-1:0][IDX_W-1:0] first;

  assign group_norm = i_hit_norm;
  assign group_inv  = i_hit_inv;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      first[g] = IDX_W'(lowest_set(SCAN'(group_norm[g] | group_inv[g])));
    end
  end

  logic [GROUPS-1:0]            any_r;
  logic [GROUPS-1:0][IDX_W-1:0] first_r;
  logic [GROUPS-1:0]            first_inv_r;
  logic [GROUPS-1:0]            sel_norm_r;
  logic [GROUPS-1:0]            sel_inv_r;

  always_ff @(posedge i_clk) begin
    if (i_enable[0]) begin
      for (int g = 0; g < GROUPS; g++) begin
        any_r[g]       <= |(group_norm[g] | group_inv[g]);
        first_r[g]     <= first[g];
        first_inv_r[g] <= !group_norm[g][first[g]];
        sel_norm_r[g]  <= group_norm[g][i_offset[IDX_W-1:0]];
        sel_inv_r[g]   <= group_inv[g][i_offset[IDX_W-1:0]];
      end
    end
  end

  // STAGE 2: ACROSS GROUPS
  // The group results are padded with zeros to 64 entries. An empty hit vector points past
  // the last group, so the hunt offset is forced to zero there.
  logic                          any;
  logic [GROUP_W-1:0]            group;
  logic [   SCAN-1:0]            first_inv_pad;
  logic [   SCAN-1:0][IDX_W-1:0] first_pad;
  logic [   SCAN-1:0]            sel_norm_pad;
  logic [   SCAN-1:0]            sel_inv_pad;

  assign any           = |any_r;
  assign group         = GROUP_W'(lowest_set(SCAN'(any_r)));
  assign first_inv_pad = SCAN'(first_inv_r);
  assign first_pad     = (SCAN * IDX_W)'(first_r);
  assign sel_norm_pad  = SCAN'(sel_norm_r);
  assign sel_inv_pad   = SCAN'(sel_inv_r);

  always_ff @(posedge i_clk) begin
    if (i_enable[1]) begin
      o_hunt_hit    <= any;
      o_hunt_inv    <= any && first_inv_pad[group];
      o_hunt_offset <= any ? {group, first_pad[group]} : '0;
      o_check_norm  <= sel_norm_pad[i_offset[OFFSET_W-1:IDX_W]];
      o_check_inv   <= sel_inv_pad[i_offset[OFFSET_W-1:IDX_W]];
    end
  end

endmodule
