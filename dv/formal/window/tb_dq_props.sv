// Random run of the delta-queue proof harness in the simulator.
module tb_dq_props;
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;

  localparam int unsigned INPUTS = DEC_LANES + DQ_CROSS;
  localparam int unsigned CYCLES = 20_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  dq_entry_t [INPUTS-1:0] i_push = '0;
  int unsigned pushed = 0;
  int unsigned merged_cycles = 0;

  always #1 i_clk = ~i_clk;

  dq_props u_props (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push)
  );

  // Inputs within the room the queue has left after this cycle's write, targets among four
  // codes, values on bit 0, as the proof assumes.
  initial begin
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    for (int unsigned t = 0; t < CYCLES; t++) begin
      int unsigned left;
      int unsigned n;
      @(negedge i_clk);
      left = u_props.left;
      n = $urandom_range(DQ_DEPTH - left);
      if (n > INPUTS) n = INPUTS;
      i_push = '0;
      for (int unsigned i = 0; i < n; i++) begin
        i_push[i].valid = 1'b1;
        i_push[i].slot  = slot_t'($urandom_range(1));
        i_push[i].entry = ENTRY_W'($urandom_range(1));
        i_push[i].value = syn_t'($urandom_range(1));
      end
      pushed += n;
      if (n > 1 && i_push[0].slot == i_push[1].slot && i_push[0].entry == i_push[1].entry) begin
        merged_cycles++;
      end
    end
    @(negedge i_clk);
    i_push = '0;
    repeat (DQ_DEPTH + 2) @(posedge i_clk);
    if (pushed != 0 && merged_cycles != 0 && u_props.agree == '1) begin
      $display("TEST PASSED (%0d deltas pushed, %0d cycles with a merge)", pushed, merged_cycles);
    end else begin
      $fatal(1, "TEST FAILED: %0d pushed, %0d merges, agree %b", pushed, merged_cycles,
             u_props.agree);
    end
    $finish;
  end

endmodule
