// Checks left unsatisfied by the channel hard decisions of one codeword.
module bfec_ldpc_syndrome
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
  import bfec_ldpc_dec_pkg::*;
(
    input logic i_clk,
    input logic [SYNDROME_CYCLES-1:0] i_enable,

    input logic [INNER_N-1:0] i_hard,  // code order

    output logic [UNSAT_W-1:0] o_unsat
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = INNER_M / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP + 1);

  // CHECK PARITIES
  logic [INNER_M-1:0] syndrome_nxt;
  logic [INNER_M-1:0] syndrome_r;

  for (genvar i = 0; i < INNER_M; i++) begin : g_check
    logic [SLOTS-1:0] check_hard;

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign check_hard[s] = i_hard[slot_bit(i, s)];
    end

    assign syndrome_nxt[i] = ^check_hard;
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[0]) syndrome_r <= syndrome_nxt;
  end

  // COUNT IN GROUPS, THEN TOTAL
  logic [GROUPS-1:0][GROUP_W-1:0] group_count_r;
  logic [UNSAT_W-1:0] unsat_nxt;

  always_ff @(posedge i_clk) begin
    if (i_enable[1]) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_count_r[g] <= GROUP_W'($countones(syndrome_r[g*GROUP+:GROUP]));
      end
    end
  end

  always_comb begin
    unsat_nxt = '0;
    for (int g = 0; g < GROUPS; g++) unsat_nxt += UNSAT_W'(group_count_r[g]);
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[2]) o_unsat <= unsat_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hard_known :
  assert property (@(posedge i_clk) i_enable[0] |-> !$isunknown(i_hard))
  else $error("hard decisions unknown on a valid word");
`endif

endmodule
