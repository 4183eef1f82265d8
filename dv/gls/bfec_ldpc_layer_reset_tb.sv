// Known-output check of the layer stage netlist, which has no reset, from unknown state.
module bfec_ldpc_layer_reset_tb;
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
  import bfec_ldpc_dec_pkg::*;

  logic clk;
  logic run;

  logic msg_load;
  logic [STAGE_CYCLES-1:0] enable;
  post_t [INNER_N-1:0] post_in;
  msg_t [LAYER_CHECKS-1:0] msg_in;
  post_t [INNER_N-1:0] post_out;
  msg_t [LAYER_CHECKS-1:0] msg_out;

  // INPUTS
  // The message register ahead of the stage loads one cycle before the first stage.
  post_t [INNER_N-1:0] post_word;
  msg_t [LAYER_CHECKS-1:0] msg_word;

  always @(posedge clk) begin
    for (int unsigned bit_index = 0; bit_index < $bits(post_word); bit_index++) begin
      post_word[bit_index/POST_W][bit_index%POST_W] <= 1'($urandom);
    end
    for (int unsigned check = 0; check < LAYER_CHECKS; check++) begin
      msg_word[check] <= $bits(msg_t)'($urandom);
    end
  end

  assign msg_load = run ? 1'b1 : 1'bx;

  // Stage s loads from the cycle the first word reaches it, as behind a reset.
  int unsigned run_cycles;

  always @(posedge clk) run_cycles <= run ? run_cycles + 1 : 0;

  always_comb begin
    for (int unsigned stage = 0; stage < STAGE_CYCLES; stage++) begin
      enable[stage] = run ? run_cycles >= stage + 1 : 1'bx;
    end
  end

  assign post_in = run ? post_word : 'x;
  assign msg_in  = run ? msg_word : 'x;

  bfec_ldpc_layer u_dut (
      .i_clk     (clk),
      .i_msg_load(msg_load),
      .i_enable  (enable),
      .i_post    (post_in),
      .i_msg     (msg_in),
      .o_post    (post_out),
      .o_msg     (msg_out)
  );

  bfec_gls_flush_check #(
      .WIDTH($bits(post_out) + $bits(msg_out)),
      .NAMES("post msg"),
      .FILL_CYCLES(STAGE_CYCLES + 1)
  ) u_check (
      .o_clk(clk),
      .o_run(run),
      .i_outputs({post_out, msg_out})
  );

endmodule
