// Line word buffer with a registered head, sized by the credits of the path.
module bfec_tx_buf #(
    parameter int unsigned DEPTH = 8,  // words, head included
    parameter int unsigned WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,

    output logic             o_valid,
    input  logic             i_pop,    // o_valid and accepted
    output logic [WIDTH-1:0] o_data
);

  localparam int unsigned RING = DEPTH - 1;
  localparam int unsigned PTR_W = $clog2(RING);
  localparam int unsigned CNT_W = $clog2(RING + 1);

  logic [ RING-1:0][WIDTH-1:0] ring_r;  // flops, a packed array so no memory is inferred
  logic [PTR_W-1:0]            wr_r;
  logic [PTR_W-1:0]            rd_r;
  logic [CNT_W-1:0]            cnt_r;
  logic                        head_free;
  logic                        to_head;
  logic                        to_ring;
  logic                        from_ring;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(RING - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // A word goes straight to the head only when the ring is empty, so order is kept.
  assign head_free = !o_valid || i_pop;
  assign from_ring = head_free && cnt_r != 0;
  assign to_head   = i_valid && head_free && cnt_r == 0;
  assign to_ring   = i_valid && !to_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      wr_r    <= '0;
      rd_r    <= '0;
      cnt_r   <= '0;
    end else begin
      if (head_free) o_valid <= from_ring || to_head;
      if (to_ring) wr_r <= ptr_inc(wr_r);
      if (from_ring) rd_r <= ptr_inc(rd_r);
      cnt_r <= cnt_r + CNT_W'(to_ring) - CNT_W'(from_ring);
    end
  end

  // The ring depth need not be a power of two, so the read is a select over the entries.
  logic [WIDTH-1:0] ring_out;

  always_comb begin
    ring_out = '0;
    for (int i = 0; i < RING; i++) begin
      if (rd_r == PTR_W'(i)) ring_out = ring_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (to_ring) ring_r[wr_r] <= i_data;
    if (from_ring) o_data <= ring_out;
    else if (to_head) o_data <= i_data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(to_ring && cnt_r == CNT_W'(RING) && !from_ring))
  else $error("line buffer overflow");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pop without a word");

  a_head_held :
  assert property (@(posedge i_clk) i_rst_n && o_valid && !i_pop |=> o_valid && $stable(o_data))
  else $error("head word changed before it was taken");
`endif

endmodule
