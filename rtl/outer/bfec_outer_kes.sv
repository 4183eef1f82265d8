// Unrolled inversionless Berlekamp-Massey solver of the outer key equation.
module bfec_outer_kes
  import bfec_pkg::*;
  import bfec_gf_pkg::*;
  import bfec_outer_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid,
    input  outer_cw_syn_t  i_syn,
    output logic           o_valid,
    output outer_locator_t o_loc
);

  // Only odd steps are run: with S(2i) = S(i)^2 every even discrepancy is zero.
  localparam int unsigned STAGES = 2 * OUTER_T - 1;

  // Step r can raise the register length to r, so more than OUTER_T errors can leave up to
  // 2 OUTER_T - 1. The decoder fails every length above OUTER_T.
  if (2 * OUTER_T - 1 >= 1 << DEG_W) begin : g_length_width_check
    $error("bfec_outer_kes: DEG_W %0d cannot hold a register length of %0d", DEG_W,
           2 * OUTER_T - 1);
  end

  logic [STAGES:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  // STAGE 1: FIRST STEP, r = 1
  bm_state_t first;
  bm_state_t iter_r[OUTER_T];

  always_comb begin
    first = '0;
    first.cw = i_syn.cw;
    first.s[1] = i_syn.syn[0];
    first.s[2] = gf14_frob(i_syn.syn[0], 1);
    first.s[3] = i_syn.syn[1];
    first.s[4] = gf14_frob(i_syn.syn[0], 2);
    first.s[5] = i_syn.syn[2];
    first.s[6] = gf14_frob(i_syn.syn[1], 1);
    first.s[7] = i_syn.syn[3];
    first.s[8] = gf14_frob(i_syn.syn[0], 3);
    first.lambda[0] = M14'(1);
    first.lambda[1] = i_syn.syn[0];
    if (i_syn.syn[0] != '0) begin
      first.corr[2] = M14'(1);
      first.gamma = i_syn.syn[0];
      first.len = DEG_W'(1);
    end else begin
      first.corr[3] = M14'(1);
      first.gamma   = M14'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) iter_r[0] <= first;
  end

  // STEPS r = 3, 5, 7: DISCREPANCY, THEN UPDATE
  for (genvar k = 1; k < OUTER_T; k++) begin : g_iter
    localparam int unsigned R = 2 * k + 1;

    bm_state_t state_r;
    gf14_t delta;
    gf14_t delta_r;
    logic update;
    bm_state_t next;

    always_comb begin
      delta = '0;
      for (int i = 0; i <= OUTER_T && i < R; i++) begin
        delta ^= gf14_mul(iter_r[k-1].lambda[i], iter_r[k-1].s[R-i]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[2*k-1]) begin
        state_r <= iter_r[k-1];
        delta_r <= delta;
      end
    end

    always_comb begin
      update = delta_r != '0 && 2 * state_r.len <= R - 1;
      next   = state_r;
      for (int i = 0; i <= OUTER_T; i++) begin
        next.lambda[i] = gf14_mul(state_r.gamma, state_r.lambda[i]) ^
            gf14_mul(delta_r, state_r.corr[i]);
      end
      next.corr = '0;
      for (int i = 2; i <= OUTER_T; i++) begin
        next.corr[i] = update ? state_r.lambda[i-2] : state_r.corr[i-2];
      end
      if (update) begin
        next.gamma = delta_r;
        next.len   = DEG_W'(R) - state_r.len;
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[2*k]) iter_r[k] <= next;
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_loc.cw = iter_r[OUTER_T-1].cw;
  assign o_loc.deg = iter_r[OUTER_T-1].len;
  assign o_loc.lambda = iter_r[OUTER_T-1].lambda;

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar k = 0; k < OUTER_T - 1; k++) begin : g_length_bound
    a_length_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[2*k+1] |-> iter_r[k].len <= DEG_W'(2 * k + 1));
  end

  a_nonzero_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_loc.lambda[0] != '0);
`endif

endmodule
