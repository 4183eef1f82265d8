// Saturating 32-bit event counter, cleared by a register write.
module bfec_regs_cnt #(
    parameter  int unsigned INC_W   = 1,
    localparam int unsigned COUNT_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_clear,
    input logic [INC_W-1:0] i_inc,

    output logic [COUNT_W-1:0] o_count,
    output logic               o_saturated  // first cycle at the maximum
);

  // COUNT
  logic [  COUNT_W:0] sum;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] count_r;

  assign sum = {1'b0, count_r} + (COUNT_W + 1)'(i_inc);

  // The increment of the clear cycle is kept, so an event is never lost to a clear.
  always_comb begin
    if (i_clear) count_nxt = COUNT_W'(i_inc);
    else if (sum[COUNT_W]) count_nxt = '1;
    else count_nxt = sum[COUNT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else count_r <= count_nxt;
  end

  assign o_count = count_r;

  // SATURATION
  // The maximum is detected on the register rather than on the sum to keep the
  // compare out of the adder stage, so the pulse comes one cycle after the count lands.
  logic full;
  logic full_r;

  assign full = &count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) full_r <= 1'b0;
    else full_r <= full;
  end

  assign o_saturated = full && !full_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Antecedents that reach into the next cycle also sample the reset, because disable iff
  // misses a reset that is low for a single cycle.
  a_hold_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && full && !i_clear |=> full)
  else $error("saturated counter moved");
  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_clear |=> count_r == COUNT_W'($past(
      i_inc
  )))
  else $error("clear lost the increment of its cycle");
  a_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_clear |=> count_r >= $past(
      count_r
  ))
  else $error("counter went down without a clear");
`endif

endmodule
