// Parity checks of codewords 1 to 3 of the aligned word, for the slip test.
module bfec_framer_slip
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
#(
    parameter int unsigned OFFSET_W = $clog2(LANES)
) (
    input logic       i_clk,
    input logic [3:0] i_enable, // a pair enters stage 1 .. 4

    // word pair from lane 288 on
    input logic [2*LANES-INNER_N-2:0] i_neg,    // LLR below zero
    input logic [2*LANES-INNER_N-2:0] i_pos,    // LLR above zero
    input logic [       OFFSET_W-1:0] i_offset,

    output logic o_fail_norm,  // more than half of the checks fail as received
    output logic o_fail_inv    // more than half fail once the LLRs are negated
);

  localparam int unsigned TEST_CW = CW_PER_CYCLE - 1;
  localparam int unsigned TEST_LANES = TEST_CW * INNER_N;
  localparam int unsigned IN_LANES = TEST_LANES + LANES - 1;
  localparam int unsigned CHECKS = TEST_CW * INNER_M;
  localparam int unsigned FAIL_LIMIT = CHECKS / 2;
  localparam int unsigned CW_CNT_W = $clog2(INNER_M + 1);
  localparam int unsigned CNT_W = $clog2(CHECKS + 1);
  localparam int unsigned NEG = 0;  // hard decisions as received
  localparam int unsigned POS = 1;  // hard decisions of the negated LLRs

  function automatic logic [INNER_N-1:0] check_mask(input int unsigned check);
    logic [INNER_N-1:0] mask;
    mask = '0;
    for (int unsigned slot = 0; slot < 2 * CIRCS; slot++) begin
      mask[info_line(check_info(check, slot))] = 1'b1;
    end
    mask[PARITY_LINE+check] = 1'b1;
    return mask;
  endfunction

  // ALIGN, TWO STAGES
  // A zero LLR is a 0 in both polarities, so the negated word is not the complement of the
  // received one and both are checked.
  logic [IN_LANES-1:0][1:0] hard;
  logic [TEST_LANES-1:0][1:0] aligned;
  logic [1:0][TEST_CW-1:0][INNER_N-1:0] aligned_r;

  always_comb begin
    for (int l = 0; l < IN_LANES; l++) hard[l] = {i_pos[l], i_neg[l]};
  end

  bfec_framer_shift #(
      .W(2),
      .OUT_LANES(TEST_LANES),
      .OFFSET_W(OFFSET_W),
      .IN_LANES(IN_LANES)
  ) u_shift (
      .i_clk(i_clk),
      .i_enable(i_enable[0]),
      .i_data(hard),
      .i_offset(i_offset),
      .o_data(aligned)
  );

  always_ff @(posedge i_clk) begin
    if (i_enable[1]) begin
      for (int l = 0; l < TEST_LANES; l++) begin
        aligned_r[NEG][l/INNER_N][l%INNER_N] <= aligned[l][NEG];
        aligned_r[POS][l/INNER_N][l%INNER_N] <= aligned[l][POS];
      end
    end
  end

  // SYNDROMES AND COUNT PER CODEWORD
  logic [1:0][TEST_CW-1:0][INNER_M-1:0] syndrome;

  for (genvar i = 0; i < INNER_M; i++) begin : g_check
    localparam logic [INNER_N-1:0] MASK = check_mask(i);
    for (genvar c = 0; c < TEST_CW; c++) begin : g_cw
      assign syndrome[NEG][c][i] = ^(aligned_r[NEG][c] & MASK);
      assign syndrome[POS][c][i] = ^(aligned_r[POS][c] & MASK);
    end
  end

  logic [1:0][TEST_CW-1:0][CW_CNT_W-1:0] cw_count_r;

  always_ff @(posedge i_clk) begin
    if (i_enable[2]) begin
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < TEST_CW; c++) begin
          cw_count_r[p][c] <= CW_CNT_W'($countones(syndrome[p][c]));
        end
      end
    end
  end

  // TOTALS AND TESTS
  logic [1:0][CNT_W-1:0] count;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      count[p] = '0;
      for (int c = 0; c < TEST_CW; c++) count[p] += CNT_W'(cw_count_r[p][c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[3]) begin
      o_fail_norm <= count[NEG] > CNT_W'(FAIL_LIMIT);
      o_fail_inv  <= count[POS] > CNT_W'(FAIL_LIMIT);
    end
  end

endmodule
