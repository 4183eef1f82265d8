// Turns the outer error locator into an affine equation over GF(2) and solves it.
module bfec_outer_affine
  import bfec_pkg::*;
  import bfec_gf_pkg::*;
  import bfec_outer_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid,
    input  outer_locator_t i_loc,
    output logic           o_valid,
    output outer_roots_t   o_roots
);

  localparam int unsigned ELIM_STAGES = M14 / ELIM_PER_STAGE;
  localparam int unsigned SETUP_STAGES = RSQRT_LAT + 4;
  localparam int unsigned STAGES = SETUP_STAGES + ELIM_STAGES + 1;

  logic [STAGES:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  // STAGE 1: QUARTIC BY DEGREE
  // The locator roots are the nonzero roots of f(x) = f4 x^4 + f3 x^3 + f2 x^2 + f1 x + f0,
  // the reversed Lambda for degree 3 and 4. Degree 2 is multiplied by x (lambda0 x + lambda1)
  // to clear the cubic term, which adds the roots 0 and lambda1/lambda0. Degree 1 is x times
  // the locator.
  outer_poly_t f;
  affine_ctx_t ctx;

  always_comb begin
    f = '0;
    case (i_loc.deg)
      DEG_W'(1): begin
        f[2] = i_loc.lambda[0];
        f[1] = i_loc.lambda[1];
      end
      DEG_W'(2): begin
        f[4] = gf14_frob(i_loc.lambda[0], 1);
        f[2] = gf14_frob(i_loc.lambda[1], 1) ^ gf14_mul(i_loc.lambda[0], i_loc.lambda[2]);
        f[1] = gf14_mul(i_loc.lambda[1], i_loc.lambda[2]);
      end
      DEG_W'(3), DEG_W'(4): begin
        for (int i = 0; i <= OUTER_T; i++) f[i] = i_loc.lambda[OUTER_T-i];
      end
      default: ;
    endcase

    ctx.cw = i_loc.cw;
    ctx.deg = i_loc.deg;
    ctx.deg_ok = 1'b0;
    for (int i = 0; i <= OUTER_T; i++) begin
      if (i_loc.deg == DEG_W'(i)) ctx.deg_ok = i_loc.lambda[i] != '0;
    end
    ctx.shifted = i_loc.deg >= DEG_W'(3) && i_loc.lambda[1] != '0;
    ctx.shift = '0;
    ctx.lead = i_loc.lambda[0];
    ctx.next = i_loc.lambda[1];
  end

  // STAGES 1 TO 5: WAIT FOR lambda1^(-1/2)
  gf14_t rsqrt_lambda1;
  outer_poly_t f_r[1:RSQRT_LAT];
  affine_ctx_t ctx_r[1:SETUP_STAGES+ELIM_STAGES];

  bfec_outer_rsqrt u_rsqrt (
      .i_clk(i_clk),
      .i_x  (i_loc.lambda[1]),
      .o_y  (rsqrt_lambda1)
  );

  always_ff @(posedge i_clk) begin
    if (i_valid) f_r[1] <= f;
    for (int s = 2; s <= RSQRT_LAT; s++) begin
      if (valid_r[s-1]) f_r[s] <= f_r[s-1];
    end
  end

  // STAGES 6 TO 8: SHIFT x = e + 1/z, e = sqrt(f1/f3)
  // The shift clears the linear term, and the reciprocal then leaves
  // f(e) z^4 + (f3 e + f2) z^2 + f3 z = f4.
  localparam int unsigned ST_E = RSQRT_LAT + 1;

  outer_poly_t f_e_r;
  outer_poly_t f_p_r;
  gf14_t e3_r;
  gf14_t f4e4_r;
  gf14_t f2e2_r;
  gf14_t f1e_r;
  gf14_t g2_shift_r;  // f3 e + f2
  gf14_t g4_r;  // g4 z^4 + g2 z^2 + g1 z = g0
  gf14_t g2_r;
  gf14_t g1_r;
  gf14_t g0_r;
  affine_ctx_t ctx_shift;

  always_comb begin
    ctx_shift = ctx_r[RSQRT_LAT];
    if (ctx_shift.shifted) begin
      ctx_shift.shift = gf14_mul(gf14_frob(f_r[RSQRT_LAT][1], M14 - 1), rsqrt_lambda1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_E-1]) f_e_r <= f_r[RSQRT_LAT];

    if (valid_r[ST_E]) begin
      f_p_r <= f_e_r;
      e3_r <= gf14_mul(gf14_frob(ctx_r[ST_E].shift, 1), ctx_r[ST_E].shift);
      f4e4_r <= gf14_mul(f_e_r[4], gf14_frob(ctx_r[ST_E].shift, 2));
      f2e2_r <= gf14_mul(f_e_r[2], gf14_frob(ctx_r[ST_E].shift, 1));
      f1e_r <= gf14_mul(f_e_r[1], ctx_r[ST_E].shift);
      g2_shift_r <= gf14_mul(f_e_r[3], ctx_r[ST_E].shift) ^ f_e_r[2];
    end

    if (valid_r[ST_E+1]) begin
      if (ctx_r[ST_E+1].shifted) begin
        g4_r <= gf14_mul(f_p_r[3], e3_r) ^ f4e4_r ^ f2e2_r ^ f1e_r ^ f_p_r[0];
        g2_r <= g2_shift_r;
        g1_r <= f_p_r[3];
        g0_r <= f_p_r[4];
      end else begin
        g4_r <= f_p_r[4];
        g2_r <= f_p_r[2];
        g1_r <= f_p_r[1];
        g0_r <= f_p_r[0];
      end
    end
  end

  // STAGE 9: MATRIX OF z -> g4 z^4 + g2 z^2 + g1 z
  affine_state_t elim_r[ELIM_STAGES+1];
  affine_state_t init;

  always_comb begin
    init   = '0;
    init.r = g0_r;
    for (int i = 0; i < M14; i++) begin
      init.v[i] = M14'(1) << i;
      init.w[i] = gf14_mul(g4_r, FROB14[2][i]) ^ gf14_mul(g2_r, FROB14[1][i]) ^
          gf14_mul(g1_r, FROB14[0][i]);
    end
  end

  // STAGES 10 TO 16: COLUMN ELIMINATION
  affine_state_t elim_next[ELIM_STAGES];

  always_comb begin
    for (int s = 0; s < ELIM_STAGES; s++) begin
      elim_next[s] = elim_r[s];
      for (int j = 0; j < ELIM_PER_STAGE; j++) begin
        elim_next[s] = affine_step(elim_next[s], ELIM_PER_STAGE * s + j);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[SETUP_STAGES-1]) elim_r[0] <= init;
    for (int s = 0; s < ELIM_STAGES; s++) begin
      if (valid_r[SETUP_STAGES+s]) elim_r[s+1] <= elim_next[s];
    end
  end

  // CONTEXT PIPELINE
  always_ff @(posedge i_clk) begin
    if (i_valid) ctx_r[1] <= ctx;
    for (int s = 2; s <= SETUP_STAGES + ELIM_STAGES; s++) begin
      if (valid_r[s-1]) ctx_r[s] <= s == ST_E ? ctx_shift : ctx_r[s-1];
    end
  end

  // STAGE 17: SOLUTION SET
  // Unused columns are the kernel basis. Four roots need a kernel of dimension two, the
  // single root of degree 1 a kernel of dimension one.
  affine_ctx_t ctx_last;
  logic [M14-1:0] free;
  logic [1:0] dim_want;
  logic [1:0] found;
  gf14_t [1:0] kernel;
  outer_roots_t roots;

  assign ctx_last = ctx_r[SETUP_STAGES+ELIM_STAGES];

  always_comb begin
    free = ~elim_r[ELIM_STAGES].used;
    dim_want = ctx_last.deg == DEG_W'(1) ? 2'd1 : 2'd2;
    found = '0;
    kernel = '0;
    for (int i = 0; i < M14; i++) begin
      if (free[i] && found < 2'd2) begin
        kernel[found[0]] = elim_r[ELIM_STAGES].v[i];
        found = found + 2'd1;
      end
    end

    roots.cw = ctx_last.cw;
    roots.deg = ctx_last.deg;
    roots.shifted = ctx_last.shifted;
    roots.shift = ctx_last.shift;
    roots.lead = ctx_last.lead;
    roots.next = ctx_last.next;
    roots.z0 = elim_r[ELIM_STAGES].u;
    roots.k1 = kernel[0];
    roots.k2 = kernel[1];
    if (ctx_last.deg == '0) begin
      roots.fail = 1'b0;
      roots.dim  = '0;
    end else begin
      roots.fail = !ctx_last.deg_ok || elim_r[ELIM_STAGES].r != '0 ||
          $countones(free) != int'(dim_want);
      roots.dim = dim_want;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES-1]) o_roots <= roots;
  end

  assign o_valid = valid_r[STAGES];

`ifndef SYNTHESIS
  // ASSERTIONS
  gf14_t lambda1_check;  // lambda1 (lambda1^(-1/2))^2

  assign lambda1_check = gf14_mul(gf14_frob(rsqrt_lambda1, 1), ctx_r[RSQRT_LAT].next);

  a_shift_reciprocal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[RSQRT_LAT] && ctx_r[RSQRT_LAT].shifted |-> lambda1_check == M14'(1));

  a_clean_has_no_roots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_roots.deg == '0 |-> !o_roots.fail && o_roots.dim == '0);

  a_shift_only_for_cubic_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_roots.shifted |-> o_roots.deg >= DEG_W'(3) && o_roots.next != '0);
`endif

endmodule
