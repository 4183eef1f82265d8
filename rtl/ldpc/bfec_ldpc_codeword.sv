// One codeword of the inner decoder: six layer stages and the channel outputs.
module bfec_ldpc_codeword
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
  import bfec_ldpc_dec_pkg::*;
(
    input logic i_clk,
    input logic [LATENCY-1:1] i_enable,  // register stage t loads on bit t

    input llr_t [INNER_N-1:0] i_llr,  // code order, from the input register

    output ldpc_cw_t o_cw
);
  /* verilator no_inline_module */

  localparam int unsigned MSG_DELAY = STAGE_CYCLES * (LAYERS - 1) - 1;  // one more in the layer
  localparam int unsigned SIGN_DELAY = LATENCY - 1;
  localparam int unsigned UNSAT_DELAY = LATENCY - 1 - SYNDROME_CYCLES;

  logic [INNER_N-1:0] chan_hard;
  post_t [INNER_N-1:0] stage_post[LAYER_STAGES+1];  // layer stage inputs, then output
  msg_t [LAYER_CHECKS-1:0] stage_msg[LAYER_STAGES];
  msg_t [LAYER_CHECKS-1:0] old_msg[LAYER_STAGES];
  logic [LAYER_STAGES-1:0] msg_load;

  for (genvar n = 0; n < INNER_N; n++) begin : g_bit
    assign stage_post[0][n] = post_t'(i_llr[n]);
    assign chan_hard[n] = i_llr[n][LLR_W-1];
  end

  // CHANNEL HARD DECISIONS
  logic [UNSAT_W-1:0] chan_unsat;

  bfec_ldpc_syndrome u_syndrome (
      .i_clk(i_clk),
      .i_enable(i_enable[SYNDROME_CYCLES:1]),
      .i_hard(chan_hard),
      .o_unsat(chan_unsat)
  );

  bfec_ldpc_delay #(
      .WIDTH(UNSAT_W),
      .DEPTH(UNSAT_DELAY)
  ) u_unsat (
      .i_clk(i_clk),
      .i_enable(i_enable[LATENCY-1:SYNDROME_CYCLES+1]),
      .i_data(chan_unsat),
      .o_data(o_cw.unsat)
  );

  bfec_ldpc_delay #(
      .WIDTH(INNER_K),
      .DEPTH(SIGN_DELAY)
  ) u_ch_sign (
      .i_clk(i_clk),
      .i_enable(i_enable[LATENCY-1:1]),
      .i_data(chan_hard[INNER_K-1:0]),
      .o_data(o_cw.ch_sign)
  );

  // LAYER STAGES
  for (genvar k = 0; k < LAYER_STAGES; k++) begin : g_stage
    localparam int unsigned FIRST = STAGE_CYCLES * k + 1;

    if (k < LAYERS) begin : g_first_iteration
      assign old_msg[k]  = '0;
      assign msg_load[k] = 1'b0;
    end else begin : g_later_iteration
      assign msg_load[k] = i_enable[FIRST-1];

      bfec_ldpc_delay #(
          .WIDTH(LAYER_CHECKS * $bits(msg_t)),
          .DEPTH(MSG_DELAY)
      ) u_msg (
          .i_clk(i_clk),
          .i_enable(i_enable[FIRST-2-:MSG_DELAY]),
          .i_data(stage_msg[k-LAYERS]),
          .o_data(old_msg[k])
      );
    end

    bfec_ldpc_layer #(
        .LAYER(k % LAYERS),
        .OLD_MESSAGES(k >= LAYERS)
    ) u_layer (
        .i_clk(i_clk),
        .i_msg_load(msg_load[k]),
        .i_enable(i_enable[FIRST+:STAGE_CYCLES]),
        .i_post(stage_post[k]),
        .i_msg(old_msg[k]),
        .o_post(stage_post[k+1]),
        .o_msg(stage_msg[k])
    );
  end

  assign o_cw.post = stage_post[LAYER_STAGES][INNER_K-1:0];

endmodule
