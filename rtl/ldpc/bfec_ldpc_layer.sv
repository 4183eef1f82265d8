// One layer stage of one codeword: the 16 checks of a layer side by side.
module bfec_ldpc_layer
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
  import bfec_ldpc_dec_pkg::*;
#(
    parameter int unsigned LAYER = 0,
    parameter bit OLD_MESSAGES = 1'b1  // messages come from an earlier iteration
) (
    input logic i_clk,
    input logic i_msg_load,  // load of the register stage ahead of this layer stage
    input logic [STAGE_CYCLES-1:0] i_enable,

    input post_t [     INNER_N-1:0] i_post,
    input msg_t  [LAYER_CHECKS-1:0] i_msg,

    output post_t [     INNER_N-1:0] o_post,
    output msg_t  [LAYER_CHECKS-1:0] o_msg
);

  localparam int unsigned OTHER_LAYER = LAYERS - 1 - LAYER;

  post_t [LAYER_CHECKS-1:0] pass_in;
  post_t [LAYER_CHECKS-1:0] pass_out;

  // MESSAGE REGISTER
  // The last stage of the message delay sits here, so that the Q stage starts at a register
  // also when a layer stage is built alone. The first iteration has no message to hold.
  msg_t  [LAYER_CHECKS-1:0] msg_r;

  if (OLD_MESSAGES) begin : g_old_msg
    always_ff @(posedge i_clk) begin
      if (i_msg_load) msg_r <= i_msg;
    end
  end else begin : g_no_msg
    assign msg_r = '0;
  end

  // CHECK-NODE UNITS
  for (genvar j = 0; j < LAYER_CHECKS; j++) begin : g_check
    localparam int unsigned CHECK = LAYERS * j + LAYER;
    localparam int unsigned OTHER_PARITY = INNER_K + LAYERS * j + OTHER_LAYER;

    post_t [SLOTS-1:0] slot_in;
    post_t [SLOTS-1:0] slot_out;

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      localparam int unsigned CODE_BIT = slot_bit(CHECK, s);

      assign slot_in[s] = i_post[CODE_BIT];
      assign o_post[CODE_BIT] = slot_out[s];
    end

    bfec_ldpc_cnu u_cnu (
        .i_clk(i_clk),
        .i_enable(i_enable),
        .i_post(slot_in),
        .i_msg(msg_r[j]),
        .o_post(slot_out),
        .o_msg(o_msg[j])
    );

    // parity bit of the other layer
    assign pass_in[j] = i_post[OTHER_PARITY];
    assign o_post[OTHER_PARITY] = pass_out[j];
  end

  // OTHER LAYER PARITY
  bfec_ldpc_delay #(
      .WIDTH(LAYER_CHECKS * POST_W),
      .DEPTH(STAGE_CYCLES)
  ) u_pass (
      .i_clk(i_clk),
      .i_enable(i_enable),
      .i_data(pass_in),
      .o_data(pass_out)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_post_known :
  assert property (@(posedge i_clk) i_enable[0] |-> !$isunknown(i_post))
  else $error("valid word with unknown posteriors");
  a_out_known :
  assert property (@(posedge i_clk) i_enable[STAGE_CYCLES-1] |=> !$isunknown(o_post))
  else $error("unknown posterior leaving the layer");
`endif

endmodule
