// Inner QC-LDPC decoder: four codewords a cycle, three layered min-sum iterations unrolled.
module bfec_ldpc_dec
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
  import bfec_ldpc_dec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_valid,
    input word_tag_t             i_tag,
    input logic                  i_eos,
    input llr_t      [LANES-1:0] i_llr,

    output logic                         o_valid,
    output word_tag_t                    o_tag,
    output logic                         o_eos,
    output ldpc_cw_t  [CW_PER_CYCLE-1:0] o_cw
);

  localparam int unsigned MSG_DELAY = STAGE_CYCLES * (LAYERS - 1);
  localparam int unsigned SIGN_DELAY = LATENCY - 1;
  localparam int unsigned UNSAT_DELAY = LATENCY - 1 - SYNDROME_CYCLES;

  // CONTROL PIPELINE
  // Stage t loads when the word in stage t-1 is valid, so a gap leaves its stages untouched.
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] eos_r;
  logic [LATENCY-1:0] load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      eos_r   <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
      eos_r   <= {eos_r[LATENCY-2:0], i_eos};
    end
  end

  assign load = {valid_r[LATENCY-2:0], i_valid};

  bfec_ldpc_delay #(
      .WIDTH($bits(word_tag_t)),
      .DEPTH(LATENCY)
  ) u_tag (
      .i_clk(i_clk),
      .i_enable(load),
      .i_data(i_tag),
      .o_data(o_tag)
  );

  assign o_valid = valid_r[LATENCY-1];
  assign o_eos   = eos_r[LATENCY-1];

  // INPUT REGISTER
  llr_t [LANES-1:0] llr_r;

  always_ff @(posedge i_clk) begin
    if (load[0]) llr_r <= i_llr;
  end

  // CODEWORDS
  post_t [INNER_N-1:0] stage_post[LAYER_STAGES+1][CW_PER_CYCLE];  // layer stage inputs, then output
  msg_t [LAYER_CHECKS-1:0] stage_msg[LAYER_STAGES][CW_PER_CYCLE];
  msg_t [LAYER_CHECKS-1:0] old_msg[LAYER_STAGES][CW_PER_CYCLE];

  for (genvar w = 0; w < CW_PER_CYCLE; w++) begin : g_cw
    logic [INNER_N-1:0] chan_hard;
    logic [INNER_K-1:0] ch_sign;
    logic [UNSAT_W-1:0] chan_unsat;
    logic [UNSAT_W-1:0] unsat;

    // line order to code order
    for (genvar n = 0; n < INNER_N; n++) begin : g_bit
      localparam int unsigned LANE = INNER_N * w + code_line(n);

      assign stage_post[0][w][n] = post_t'(llr_r[LANE]);
      assign chan_hard[n] = llr_r[LANE][LLR_W-1];
    end

    // channel hard decisions
    bfec_ldpc_syndrome u_syndrome (
        .i_clk(i_clk),
        .i_enable(load[SYNDROME_CYCLES:1]),
        .i_hard(chan_hard),
        .o_unsat(chan_unsat)
    );

    bfec_ldpc_delay #(
        .WIDTH(UNSAT_W),
        .DEPTH(UNSAT_DELAY)
    ) u_unsat (
        .i_clk(i_clk),
        .i_enable(load[LATENCY-1:SYNDROME_CYCLES+1]),
        .i_data(chan_unsat),
        .o_data(unsat)
    );

    bfec_ldpc_delay #(
        .WIDTH(INNER_K),
        .DEPTH(SIGN_DELAY)
    ) u_ch_sign (
        .i_clk(i_clk),
        .i_enable(load[LATENCY-1:1]),
        .i_data(chan_hard[INNER_K-1:0]),
        .o_data(ch_sign)
    );

    // layer stages
    for (genvar k = 0; k < LAYER_STAGES; k++) begin : g_stage
      localparam int unsigned FIRST = STAGE_CYCLES * k + 1;

      if (k < LAYERS) begin : g_first_iteration
        assign old_msg[k][w] = '0;
      end else begin : g_later_iteration
        bfec_ldpc_delay #(
            .WIDTH(LAYER_CHECKS * $bits(msg_t)),
            .DEPTH(MSG_DELAY)
        ) u_msg (
            .i_clk(i_clk),
            .i_enable(load[FIRST-1-:MSG_DELAY]),
            .i_data(stage_msg[k-LAYERS][w]),
            .o_data(old_msg[k][w])
        );
      end

      bfec_ldpc_layer #(
          .LAYER(k % LAYERS)
      ) u_layer (
          .i_clk(i_clk),
          .i_enable(load[FIRST+:STAGE_CYCLES]),
          .i_post(stage_post[k][w]),
          .i_msg(old_msg[k][w]),
          .o_post(stage_post[k+1][w]),
          .o_msg(stage_msg[k][w])
      );
    end

    assign o_cw[w].post = stage_post[LAYER_STAGES][w][INNER_K-1:0];
    assign o_cw[w].ch_sign = ch_sign;
    assign o_cw[w].unsat = unsat;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_eos}))
  else $error("valid or eos unknown");
  for (genvar w = 0; w < CW_PER_CYCLE; w++) begin : g_cw_check
    a_unsat_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid |-> o_cw[w].unsat <= UNSAT_W'(INNER_M))
    else $error("unsatisfied count above %0d", INNER_M);
  end
`endif

endmodule
