// Clock and known-value check for the gate-level benches of datapath modules without reset.
module bfec_gls_flush_check #(
    parameter int unsigned WIDTH = 1,
    parameter string NAMES = "",  // outputs, most significant first
    parameter int unsigned UNKNOWN_CYCLES = 4,
    parameter int unsigned FILL_CYCLES = 1,  // cycles from a word at the inputs to the outputs
    parameter int unsigned CHECK_CYCLES = 16
) (
    output logic             o_clk,
    output logic             o_run,     // loads enabled, inputs known
    input  logic [WIDTH-1:0] i_outputs
);

  localparam realtime CLOCK_PERIOD = 2.083ns;

  int unsigned checks = 0;
  int unsigned errors = 0;

  initial begin
    o_clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) o_clk = ~o_clk;
  end

  // Loads and inputs are unknown first, then every stage loads a new known word in every
  // cycle. Once the first word has passed every stage, no output bit may be unknown.
  initial begin
    o_run = 1'b0;
    repeat (UNKNOWN_CYCLES) @(posedge o_clk);
    #(CLOCK_PERIOD / 4);

    o_run = 1'b1;
    repeat (FILL_CYCLES - 1) @(posedge o_clk);
    repeat (CHECK_CYCLES) begin
      @(posedge o_clk);
      #(CLOCK_PERIOD / 4);
      checks++;
      if ($isunknown(i_outputs)) begin
        int unsigned unknown_bits = 0;
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          unknown_bits += $isunknown(i_outputs[bit_index]);
        end
        errors++;
        $error("%0d unknown output bits (%s) at %t", unknown_bits, NAMES, $realtime);
      end
    end

    if (checks == 0 || errors != 0) begin
      $fatal(1, "flush check failed: %0d of %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks, outputs known once a word has passed every stage", checks);
    $finish;
  end

endmodule
