// Inner correction count of one word, a three-stage popcount.
module bfec_handoff_corr
  import bfec_pkg::*;
#(
    localparam int unsigned BITS = CW_PER_CYCLE * INNER_K,
    localparam int unsigned COUNT_W = $clog2(BITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_valid,
    input logic [BITS-1:0] i_flips,  // hard bit differs from channel sign

    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned LEAF = 16;
  localparam int unsigned LEAVES = BITS / LEAF;
  localparam int unsigned FAN = 8;
  localparam int unsigned MIDS = LEAVES / FAN;
  localparam int unsigned LEAF_W = $clog2(LEAF + 1);
  localparam int unsigned MID_W = $clog2(LEAF * FAN + 1);

  // LEAF COUNTS
  logic                          valid_s1_r;
  logic [LEAVES-1:0][LEAF_W-1:0] leaf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_s1_r <= 1'b0;
    else valid_s1_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int g = 0; g < LEAVES; g++) leaf_r[g] <= LEAF_W'($countones(i_flips[LEAF*g+:LEAF]));
    end
  end

  // MIDDLE SUMS
  logic                       valid_s2_r;
  logic [MIDS-1:0][MID_W-1:0] mid_nxt;
  logic [MIDS-1:0][MID_W-1:0] mid_r;

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      mid_nxt[m] = '0;
      for (int g = 0; g < FAN; g++) mid_nxt[m] += MID_W'(leaf_r[FAN*m+g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_s2_r <= 1'b0;
    else valid_s2_r <= valid_s1_r;
  end

  always_ff @(posedge i_clk) begin
    if (valid_s1_r) mid_r <= mid_nxt;
  end

  // WORD TOTAL
  logic [COUNT_W-1:0] total;

  always_comb begin
    total = '0;
    for (int m = 0; m < MIDS; m++) total += COUNT_W'(mid_r[m]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_count <= '0;
    else o_count <= valid_s2_r ? total : '0;
  end

endmodule
