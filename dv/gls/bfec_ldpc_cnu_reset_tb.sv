// Known-output check of the check-node unit netlist, which has no reset, from unknown state.
module bfec_ldpc_cnu_reset_tb;
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
  import bfec_ldpc_dec_pkg::*;

  logic clk;
  logic run;

  logic [STAGE_CYCLES-1:0] enable;
  post_t [SLOTS-1:0] post_in;
  msg_t msg_in;
  post_t [SLOTS-1:0] post_out;
  msg_t msg_out;

  // INPUTS
  // No datapath register of the inner decoder is reset, so a word must flush every one.
  post_t [SLOTS-1:0] post_word;
  msg_t msg_word;

  always @(posedge clk) begin
    for (int unsigned bit_index = 0; bit_index < $bits(post_word); bit_index++) begin
      post_word[bit_index/POST_W][bit_index%POST_W] <= 1'($urandom);
    end
    msg_word <= $bits(msg_t)'($urandom);
  end

  // Stage s loads from the cycle the first word reaches it, as behind a reset.
  int unsigned run_cycles;

  always @(posedge clk) run_cycles <= run ? run_cycles + 1 : 0;

  always_comb begin
    for (int unsigned stage = 0; stage < STAGE_CYCLES; stage++) begin
      enable[stage] = run ? run_cycles >= stage : 1'bx;
    end
  end

  assign post_in = run ? post_word : 'x;
  assign msg_in  = run ? msg_word : 'x;

  bfec_ldpc_cnu u_dut (
      .i_clk   (clk),
      .i_enable(enable),
      .i_post  (post_in),
      .i_msg   (msg_in),
      .o_post  (post_out),
      .o_msg   (msg_out)
  );

  bfec_gls_flush_check #(
      .WIDTH($bits(post_out) + $bits(msg_out)),
      .NAMES("post msg"),
      .FILL_CYCLES(STAGE_CYCLES)
  ) u_check (
      .o_clk(clk),
      .o_run(run),
      .i_outputs({post_out, msg_out})
  );

endmodule
