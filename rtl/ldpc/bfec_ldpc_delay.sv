// Data delay line whose stages load only when the word moving in is valid.
module bfec_ldpc_delay #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 1
) (
    input  logic             i_clk,
    input  logic [DEPTH-1:0] i_enable,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] stage_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_enable[0]) stage_r[0] <= i_data;
    for (int d = 1; d < DEPTH; d++) begin
      if (i_enable[d]) stage_r[d] <= stage_r[d-1];
    end
  end

  assign o_data = stage_r[DEPTH-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_data_known :
  assert property (@(posedge i_clk) i_enable[0] |-> !$isunknown(i_data))
  else $error("valid word with unknown data");
`endif

endmodule
