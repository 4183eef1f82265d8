// Pipelined discrete log in GF(2^14), giving the outer-codeword bit of a locator.
module bfec_outer_log
  import bfec_pkg::*;
  import bfec_gf_pkg::*;
  import bfec_outer_pkg::*;
(
    input  logic           i_clk,
    input  gf14_t          i_x,
    output outer_log_ent_t o_log
);

  // STAGES 1 TO 5: x^129, x^381 AND x^5461
  // Powers of order 127, 43 and 3. The chains build x^(2^7-1) and x^(4^7-1)/3 one
  // multiply a stage.
  gf14_t x_1_r;
  gf14_t x_2_r;
  gf14_t x_3_r;
  gf14_t p3_1_r;  // x^3
  gf14_t p7_2_r;
  gf14_t p63_3_r;
  gf14_t p127_4_r;
  gf14_t q5_1_r;  // x^5
  gf14_t q5_2_r;
  gf14_t q85_2_r;
  gf14_t q1365_3_r;
  gf14_t q5461_4_r;
  gf14_t [LOG_MODS-1:0] power_5_r;  // x^5461, x^381, x^129
  gf14_t [4:1] p129_r;

  always_ff @(posedge i_clk) begin
    x_1_r <= i_x;
    p3_1_r <= gf14_mul(gf14_frob(i_x, 1), i_x);
    q5_1_r <= gf14_mul(gf14_frob(i_x, 2), i_x);
    p129_r[1] <= gf14_mul(gf14_frob(i_x, 7), i_x);

    x_2_r <= x_1_r;
    p7_2_r <= gf14_mul(gf14_frob(p3_1_r, 1), x_1_r);
    q5_2_r <= q5_1_r;
    q85_2_r <= gf14_mul(gf14_frob(q5_1_r, 4), q5_1_r);

    x_3_r <= x_2_r;
    p63_3_r <= gf14_mul(gf14_frob(p7_2_r, 3), p7_2_r);
    q1365_3_r <= gf14_mul(gf14_frob(q85_2_r, 4), q5_2_r);

    p127_4_r <= gf14_mul(gf14_frob(p63_3_r, 1), x_3_r);
    q5461_4_r <= gf14_mul(gf14_frob(q1365_3_r, 2), x_3_r);

    for (int s = 2; s <= 4; s++) p129_r[s] <= p129_r[s-1];

    power_5_r[0] <= q5461_4_r;
    power_5_r[1] <= gf14_mul(gf14_frob(p127_4_r, 1), p127_4_r);
    power_5_r[2] <= p129_r[4];
  end

  // STAGE 6: RESIDUES BY TABLE MATCH
  // Each match selects its residue's term of 15327 - e directly. Zero matches nothing.
  localparam log_powers_t POWERS[LOG_MODS] = '{
      build_log_powers(LOG_MOD[0]),
      build_log_powers(LOG_MOD[1]),
      build_log_powers(LOG_MOD[2])
  };
  localparam log_terms_t TERMS[LOG_MODS] = '{
      build_log_terms(LOG_MOD[0], 1'b1),
      build_log_terms(LOG_MOD[1], 1'b0),
      build_log_terms(LOG_MOD[2], 1'b0)
  };

  log_term_t [LOG_MODS-1:0] term;
  logic [LOG_MODS-1:0] hit;
  log_term_t [LOG_MODS-1:0] term_6_r;
  logic hit_6_r;

  always_comb begin
    term = '0;
    hit  = '0;
    for (int m = 0; m < LOG_MODS; m++) begin
      for (int k = 0; k < LOG_MOD_MAX; k++) begin
        if (k < LOG_MOD[m] && power_5_r[m] == POWERS[m][k]) begin
          term[m] |= TERMS[m][k];
          hit[m] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    term_6_r <= term;
    hit_6_r  <= &hit;
  end

  // STAGE 7: SUM MODULO 16383
  localparam int unsigned SUM_W = OUTER_POS_W + 2;

  logic [SUM_W-1:0] sum;
  log_term_t sum_less_one;
  log_term_t sum_less_two;
  log_term_t pos_7_r;
  logic hit_7_r;

  always_comb begin
    sum = SUM_W'(term_6_r[0]) + SUM_W'(term_6_r[1]) + SUM_W'(term_6_r[2]);
    sum_less_one = OUTER_POS_W'(sum - SUM_W'(ORDER14));
    sum_less_two = OUTER_POS_W'(sum - SUM_W'(2 * ORDER14));
  end

  always_ff @(posedge i_clk) begin
    hit_7_r <= hit_6_r;
    if (sum >= SUM_W'(2 * ORDER14)) pos_7_r <= sum_less_two;
    else if (sum >= SUM_W'(ORDER14)) pos_7_r <= sum_less_one;
    else pos_7_r <= sum[OUTER_POS_W-1:0];
  end

  // STAGE 8: KEPT BITS
  // Exponents past 15327 wrap to 15328..16382 here, outside the shortened codeword.
  always_ff @(posedge i_clk) begin
    o_log.kept <= hit_7_r && pos_7_r <= OUTER_POS_W'(OUTER_EXP_MAX);
    o_log.pos  <= pos_7_r;
  end

endmodule
