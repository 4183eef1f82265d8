// Pipelined x^(-1/2) = x^8191 in GF(2^14) by an Itoh-Tsujii chain, zero mapping to zero.
module bfec_outer_rsqrt
  import bfec_gf_pkg::*;
  import bfec_outer_pkg::*;
(
    input  logic  i_clk,
    input  gf14_t i_x,
    output gf14_t o_y
);

  // Every stage squares its way up to the next 2^k - 1 power and takes one multiply.
  gf14_t x_1_r;
  gf14_t x_2_r;
  gf14_t x_3_r;
  gf14_t x_4_r;
  gf14_t p3_1_r;  // x^(2^2-1)
  gf14_t p7_2_r;  // x^(2^3-1)
  gf14_t p63_3_r;  // x^(2^6-1)
  gf14_t p4095_4_r;  // x^(2^12-1)
  gf14_t p8191_5_r;  // x^(2^13-1)

  always_ff @(posedge i_clk) begin
    x_1_r <= i_x;
    p3_1_r <= gf14_mul(gf14_frob(i_x, 1), i_x);

    x_2_r <= x_1_r;
    p7_2_r <= gf14_mul(gf14_frob(p3_1_r, 1), x_1_r);

    x_3_r <= x_2_r;
    p63_3_r <= gf14_mul(gf14_frob(p7_2_r, 3), p7_2_r);

    x_4_r <= x_3_r;
    p4095_4_r <= gf14_mul(gf14_frob(p63_3_r, 6), p63_3_r);

    p8191_5_r <= gf14_mul(gf14_frob(p4095_4_r, 1), x_4_r);
  end

  assign o_y = p8191_5_r;

endmodule
