// Outer BCH decoder: syndromes, key equation, affine root solver and bit positions.
module bfec_outer_dec
  import bfec_pkg::*;
  import bfec_outer_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  drain_t     i_drain,
    output logic       o_res_valid,
    output outer_res_t o_res
);

  logic syn_valid;
  outer_cw_syn_t syn;
  logic loc_valid;
  outer_locator_t loc;
  logic roots_valid;
  outer_roots_t roots;

  bfec_outer_syn u_syn (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_drain(i_drain),
      .o_valid(syn_valid),
      .o_syn  (syn)
  );

  bfec_outer_kes u_kes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(syn_valid),
      .i_syn  (syn),
      .o_valid(loc_valid),
      .o_loc  (loc)
  );

  bfec_outer_affine u_affine (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(loc_valid),
      .i_loc  (loc),
      .o_valid(roots_valid),
      .o_roots(roots)
  );

  bfec_outer_locate u_locate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (roots_valid),
      .i_roots    (roots),
      .o_res_valid(o_res_valid),
      .o_res      (o_res)
  );

endmodule
