// In-flight tracker of the staircase window: one stale bit per code of the sets in the pass.
module bfec_sc_win_track
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
#(
    parameter int unsigned NDEC  = DECODERS,
    parameter int unsigned NX    = CROSS_DELTAS,
    parameter int unsigned CODES = ROWS
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot of each set of the pass, j-3 .. j
    input slot_t [PASS_SETS-1:0] i_set_slot,

    // reads: the stale bit starts as "a delta for this code is queued or just decided"
    input issue_t [NDEC-1:0] i_issue,
    input logic   [NDEC-1:0] i_queued,

    // crossing deltas decided one cycle ago
    input delta_t [NX-1:0] i_mark,

    // stale bits of codes about to be decided
    input  ofs_t  [NDEC-1:0] i_query_ofs,
    input  code_t [NDEC-1:0] i_query_code,
    output logic  [NDEC-1:0] o_query_bit
);

  localparam int unsigned INDEX_W = $clog2(CODES);

  logic [PASS_SETS-1:0][CODES-1:0] bit_r;
  logic [PASS_SETS-1:0][CODES-1:0] mark_vec;
  logic [PASS_SETS-1:0][CODES-1:0] issue_vec;
  logic [PASS_SETS-1:0][CODES-1:0] init_vec;

  // MARKS
  always_comb begin
    mark_vec = '0;
    for (int k = 0; k < NX; k++) begin
      for (int o = 0; o < PASS_SETS; o++) begin
        if (i_mark[k].valid && i_mark[k].slot == i_set_slot[o])
          mark_vec[o][INDEX_W'(i_mark[k].code)] = 1'b1;
      end
    end
  end

  // READS
  always_comb begin
    issue_vec = '0;
    init_vec  = '0;
    for (int d = 0; d < NDEC; d++) begin
      if (i_issue[d].valid) begin
        issue_vec[i_issue[d].ofs][INDEX_W'(i_issue[d].code)] = 1'b1;
        init_vec[i_issue[d].ofs][INDEX_W'(i_issue[d].code)]  = i_queued[d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_r <= '0;
    end else begin
      bit_r <= (bit_r & ~issue_vec) | init_vec | mark_vec;
    end
  end

  always_comb begin
    for (int d = 0; d < NDEC; d++) begin
      o_query_bit[d] = bit_r[i_query_ofs[d]][INDEX_W'(i_query_code[d])];
    end
  end

endmodule
