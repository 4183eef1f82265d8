// Inner LDPC encoder, four codewords a cycle in line order.
module bfec_ldpc_enc
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
#(
    parameter int unsigned TAG_W = 1  // sideband carried with the word
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                 i_valid,
    input logic [       TAG_W-1:0]              i_tag,
    input logic [CW_PER_CYCLE-1:0][INNER_K-1:0] i_info,   // codeword w is row w/2, half w%2

    output logic             o_valid,
    output logic [TAG_W-1:0] o_tag,
    output logic [LANES-1:0] o_line
);

  localparam int unsigned INFO_SLOTS = ROW_WEIGHT - 1;

  // PARITY AND LINE ORDER
  logic [LANES-1:0] line;

  for (genvar w = 0; w < CW_PER_CYCLE; w++) begin : g_cw
    for (genvar k = 0; k < INNER_K; k++) begin : g_info
      assign line[INNER_N*w+info_line(k)] = i_info[w][k];
    end

    for (genvar i = 0; i < INNER_M; i++) begin : g_check
      logic [INFO_SLOTS-1:0] bits;

      for (genvar s = 0; s < INFO_SLOTS; s++) begin : g_slot
        assign bits[s] = i_info[w][check_info(i, s)];
      end

      assign line[INNER_N*w+PARITY_LINE+i] = ^bits;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_tag  <= i_tag;
      o_line <= line;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("encoder valid unknown");

  a_info_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_info))
  else $error("information bits unknown");
`endif

endmodule
