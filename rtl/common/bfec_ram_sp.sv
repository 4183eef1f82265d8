// One-port RAM: a fakeram macro where the shape has one, flops below 4,096 bits.
module bfec_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // MACRO OR FLOPS
  if (DEPTH == 64 && WIDTH == 256) begin : g_macro_64x256
    fakeram7_64x256 u_macro (
        .clk(i_clk),
        .ce_in(i_ce),
        .we_in(i_we),
        .addr_in(i_addr),
        .wd_in(i_wdata),
        .rd_out(o_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 256) begin : g_macro_256x256
    fakeram7_256x256 u_macro (
        .clk(i_clk),
        .ce_in(i_ce),
        .we_in(i_we),
        .addr_in(i_addr),
        .wd_in(i_wdata),
        .rd_out(o_rdata)
    );
  end else if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) mem_r[i_addr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) rdata_r <= mem_r[i_addr];
    end

    assign o_rdata = rdata_r;
  end else begin : g_no_macro
    $error("bfec_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DEPTH < (1 << ADDR_W)) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge i_clk) i_ce |-> i_addr < ADDR_W'(DEPTH))
    else $error("address out of range");
  end
  a_no_x_ctrl :
  assert property (@(posedge i_clk) !$isunknown(i_ce) && (!i_ce || !$isunknown({i_we, i_addr})))
  else $error("unknown RAM control");
`endif

endmodule
