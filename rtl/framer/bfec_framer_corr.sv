// Alignment-word mismatch count and threshold tests at every lane offset.
module bfec_framer_corr
  import bfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [FR_THRESH_W-1:0] i_thresh,
    input logic                   i_enable,  // a pair enters stage 2

    input logic [LANES+AW_W-2:0] i_window,  // hard decisions, this word then the next

    output logic [LANES-1:0] o_hit_norm,
    output logic [LANES-1:0] o_hit_inv
);

  localparam int unsigned SEGS = 4;
  localparam int unsigned SEG = AW_W / SEGS;
  localparam int unsigned SEG_CNT_W = $clog2(SEG + 1);
  localparam int unsigned CNT_W = $clog2(AW_W + 1);

  // THRESHOLDS
  logic [CNT_W-1:0] thresh_norm_r;
  logic [CNT_W-1:0] thresh_inv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thresh_norm_r <= CNT_W'(FR_THRESH_DEF);
      thresh_inv_r  <= CNT_W'(AW_W - FR_THRESH_DEF);
    end else begin
      thresh_norm_r <= CNT_W'(i_thresh);
      thresh_inv_r  <= CNT_W'(AW_W) - CNT_W'(i_thresh);
    end
  end

  // SEGMENT COUNTS
  // Four 32-bit compressor trees per offset in the first stage, their sum in the second.
  // The counts load every cycle, without the enable multiplexer on the longest path. The
  // window holds a pair only in the cycle after a valid word, and the next stage reads the
  // counts only in the cycle after that, so the counts of a gap are never used.
  logic [SEGS-1:0][SEG_CNT_W-1:0] seg_count_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < LANES; o++) begin
      for (int s = 0; s < SEGS; s++) begin
        seg_count_r[o][s] <=
            SEG_CNT_W'($countones(i_window[o+s*SEG+:SEG] ^ ALIGN_WORD[s*SEG+:SEG]));
      end
    end
  end

  // TOTAL AND TESTS
  function automatic logic [CNT_W-1:0] total(input logic [SEGS-1:0][SEG_CNT_W-1:0] seg_count);
    logic [CNT_W-1:0] sum;
    sum = '0;
    for (int s = 0; s < SEGS; s++) sum += CNT_W'(seg_count[s]);
    return sum;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int o = 0; o < LANES; o++) begin
        o_hit_norm[o] <= total(seg_count_r[o]) <= thresh_norm_r;
        o_hit_inv[o]  <= total(seg_count_r[o]) >= thresh_inv_r;
      end
    end
  end

endmodule
