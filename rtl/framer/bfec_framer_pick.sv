// Hunt hit qualified on the zero bits of the header, and the test results at the recorded
// offset.
module bfec_framer_pick
  import bfec_pkg::*;
#(
    parameter int unsigned OFFSET_W   = $clog2(LANES),
    parameter int unsigned IDX_W      = 5,              // offsets 32g to 32g+31 form group g
    parameter int unsigned ZERO_BITS  = 88,
    parameter int unsigned ZERO_LIMIT = 22
) (
    input logic       i_clk,
    input logic [2:0] i_enable, // a pair enters stage 1, 2, 3

    input logic [LANES-1:0] i_hit_norm,
    input logic [LANES-1:0] i_hit_inv,
    input logic [OFFSET_W-1:0] i_offset,  // recorded offset

    // zero bits of the header for every offset, in step with stage 2
    input logic [LANES+ZERO_BITS-2:0] i_zero_neg,  // LLR below zero
    input logic [LANES+ZERO_BITS-2:0] i_zero_pos,  // LLR above zero

    output logic                o_hunt_hit,
    output logic                o_hunt_inv,
    output logic [OFFSET_W-1:0] o_hunt_offset,
    output logic                o_check_norm,
    output logic                o_check_inv
);

  localparam int unsigned GROUP = 1 << IDX_W;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned GROUP_W = OFFSET_W - IDX_W;
  localparam int unsigned SCAN_W = 6;
  localparam int unsigned SCAN = 1 << SCAN_W;
  localparam int unsigned ZERO_SPAN = GROUP + ZERO_BITS - 1;  // lanes that one group needs
  localparam int unsigned ONES_W = $clog2(ZERO_SPAN + 1);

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

  // STAGE 2: QUALIFY EACH GROUP'S FIRST HIT
  // The zero bits of a candidate are the ZERO_BITS lanes of its group's window from its fine
  // offset on. They are masked rather than shifted out, so the count follows a shallow decode
  // of the offset. Each group reads its window in the polarity of its own first hit.
  logic [GROUPS-1:0][ZERO_SPAN-1:0] zero_group;
  logic [GROUPS-1:0][ZERO_SPAN-1:0] in_field;
  logic [GROUPS-1:0][   ONES_W-1:0] ones;
  logic [GROUPS-1:0]                qualified;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      zero_group[g] = first_inv_r[g] ? i_zero_pos[g*GROUP+:ZERO_SPAN]
                                     : i_zero_neg[g*GROUP+:ZERO_SPAN];
      for (int i = 0; i < ZERO_SPAN; i++) begin
        in_field[g][i] = i >= int'(first_r[g]) && i < int'(first_r[g]) + ZERO_BITS;
      end
      ones[g] = ONES_W'($countones(zero_group[g] & in_field[g]));
      qualified[g] = any_r[g] && ones[g] <= ONES_W'(ZERO_LIMIT);
    end
  end

  // The recorded offset's group is padded with zeros to 64 entries.
  logic [SCAN-1:0] sel_norm_pad;
  logic [SCAN-1:0] sel_inv_pad;

  assign sel_norm_pad = SCAN'(sel_norm_r);
  assign sel_inv_pad  = SCAN'(sel_inv_r);

  logic [GROUPS-1:0]            qualified_r;
  logic [GROUPS-1:0][IDX_W-1:0] cand_first_r;
  logic [GROUPS-1:0]            cand_inv_r;
  logic                         check_norm_r;
  logic                         check_inv_r;

  always_ff @(posedge i_clk) begin
    if (i_enable[1]) begin
      qualified_r  <= qualified;
      cand_first_r <= first_r;
      cand_inv_r   <= first_inv_r;
      check_norm_r <= sel_norm_pad[i_offset[OFFSET_W-1:IDX_W]];
      check_inv_r  <= sel_inv_pad[i_offset[OFFSET_W-1:IDX_W]];
    end
  end

  // STAGE 3: ACROSS GROUPS
  // The lowest qualified group is marked one-hot, and AND-OR trees take its hit.
  logic [  GROUPS-1:0] first_group;
  logic [OFFSET_W-1:0] hunt_offset;

  always_comb begin
    hunt_offset = '0;
    for (int g = 0; g < GROUPS; g++) begin
      first_group[g] = qualified_r[g] && !(|(qualified_r & ((GROUPS'(1) << g) - GROUPS'(1))));
      hunt_offset |= first_group[g] ? {GROUP_W'(g), cand_first_r[g]} : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[2]) begin
      o_hunt_hit    <= |qualified_r;
      o_hunt_inv    <= |(first_group & cand_inv_r);
      o_hunt_offset <= hunt_offset;
      o_check_norm  <= check_norm_r;
      o_check_inv   <= check_inv_r;
    end
  end

endmodule
