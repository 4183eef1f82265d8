// Outer-code syndromes S1, S3, S5 and S7 accumulated over the drained row pairs.
module bfec_outer_syn
  import bfec_pkg::*;
  import bfec_gf_pkg::*;
  import bfec_outer_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_valid,
    input  drain_t        i_drain,
    output logic          o_valid,
    output outer_cw_syn_t o_syn
);

  // ROW PAIR CONTRIBUTION
  pair_mask_t bits;
  logic [PAIR_IN_CW_W-1:0] pair_in_cw;

  assign bits = {i_drain.row[1][INFO_COLS-1:0], i_drain.row[0][INFO_COLS-1:0]};
  assign pair_in_cw = i_drain.pair[PAIR_IN_CW_W-1:0];

  logic part_valid_r;
  logic part_first_r;
  logic part_last_r;
  logic [CW_W-1:0] part_cw_r;
  outer_syn_t part_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      part_first_r <= pair_in_cw == '0;
      part_last_r <= pair_in_cw == PAIR_IN_CW_W'(PAIRS_PER_CW - 1);
      part_cw_r <= i_drain.pair[PAIR_IN_CW_W+:CW_W];
    end
  end

  for (genvar j = 0; j < NSYN; j++) begin : g_syn
    for (genvar b = 0; b < M14; b++) begin : g_bit
      localparam pair_mask_t MASK = build_syn_mask(j, b);

      always_ff @(posedge i_clk) begin
        if (i_valid) part_r[j][b] <= ^(bits & MASK);
      end
    end
  end

  // HORNER ACCUMULATION
  // A codeword opens on its first pair, so pairs left over from before a reset are not counted.
  logic open_r;
  logic out_valid_r;
  logic [CW_W-1:0] out_cw_r;
  outer_syn_t acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= part_valid_r && part_last_r && open_r;
      if (part_valid_r && part_first_r) begin
        open_r <= 1'b1;
      end else if (part_valid_r && part_last_r) begin
        open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (part_valid_r) begin
      out_cw_r <= part_cw_r;
      for (int j = 0; j < NSYN; j++) begin
        acc_r[j] <= (part_first_r ? '0 : gf14_mul(acc_r[j], SYN_STEP[j])) ^ part_r[j];
      end
    end
  end

  assign o_valid   = out_valid_r;
  assign o_syn.cw  = out_cw_r;
  assign o_syn.syn = acc_r;

  // Columns past the information region, the block flags and the row syndromes are the
  // output stage's business.
  logic drain_unused;
  assign drain_unused = ^{
      i_drain.sob,
      i_drain.eob,
      i_drain.chk_skip,
      i_drain.syn,
      i_drain.row[1][COLS-1:INFO_COLS],
      i_drain.row[0][COLS-1:INFO_COLS]
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [PAIR_IN_CW_W-1:0] next_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) next_pair_r <= '0;
    else if (i_valid) next_pair_r <= pair_in_cw + 1'b1;
  end

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && pair_in_cw != '0 |-> pair_in_cw == next_pair_r)
  else $error("bfec_outer_syn: row pair %0d out of order", i_drain.pair);
`endif

endmodule
