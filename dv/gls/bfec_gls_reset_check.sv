// Clock, reset and known-value check shared by the gate-level reset benches.
module bfec_gls_reset_check #(
    parameter int unsigned WIDTH = 1,
    parameter string NAMES = "",  // control outputs, most significant first
    parameter int unsigned RESET_CYCLES = 4,
    parameter int unsigned IDLE_IN_RESET = 0,  // last reset cycles with the inputs idle
    parameter int unsigned IDLE_CYCLES = 16,
    parameter int unsigned TRAFFIC_CYCLES = 8
) (
    output logic             o_clk,
    output logic             o_rst_n,
    output logic             o_idle,    // reset released, control inputs idle
    input  logic [WIDTH-1:0] i_control
);

  localparam realtime CLOCK_PERIOD = 2.083ns;

  int unsigned checks = 0;
  int unsigned errors = 0;

  initial begin
    o_clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) o_clk = ~o_clk;
  end

  task automatic check_control(input string phase);
    logic [WIDTH-1:0] unknown;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      unknown[bit_index] = $isunknown(i_control[bit_index]);
    end
    checks++;
    if (unknown != '0) begin
      errors++;
      $error("%s: unknown control outputs (%s) = %b at %t", phase, NAMES, unknown, $realtime);
    end
  endtask

  // Reset is held with every input unknown and released with the control inputs idle,
  // while data inputs stay unknown. Outputs are sampled a quarter period after each edge.
  // An output that follows an input in the same cycle is known in reset only once that
  // input is, so such a bench takes idle inputs in the last IDLE_IN_RESET cycles of reset.
  task automatic reset_and_check(input int unsigned cycles, input string phase,
                                 input bit check_in_reset);
    o_rst_n = 1'b0;
    for (int unsigned cycle = 1; cycle <= cycles; cycle++) begin
      if (cycle + IDLE_IN_RESET > cycles) o_idle = 1'b1;
      @(posedge o_clk);
      #(CLOCK_PERIOD / 4);
    end
    if (check_in_reset) check_control({phase, ", in reset"});

    o_idle  = 1'b1;
    o_rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(posedge o_clk);
      #(CLOCK_PERIOD / 4);
      check_control({phase, ", after reset"});
    end
  endtask

  // POWER-UP AND MID-TRAFFIC RESETS
  // The second reset follows cycles of unknown control inputs and lasts one cycle, which
  // the interface specification makes a complete reset. Units whose registers take a
  // registered copy of the reset reach their reset values only after that cycle, so the
  // outputs are not checked within it.
  initial begin
    o_rst_n = 1'b0;
    o_idle  = 1'b0;
    reset_and_check(RESET_CYCLES, "power-up", 1'b1);

    o_idle = 1'b0;
    repeat (TRAFFIC_CYCLES) @(posedge o_clk);
    #(CLOCK_PERIOD / 4);
    reset_and_check(1, "mid-traffic", 1'b0);

    if (checks == 0 || errors != 0) begin
      $fatal(1, "reset check failed: %0d of %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks, control outputs known from the end of each reset", checks);
    $finish;
  end

endmodule
