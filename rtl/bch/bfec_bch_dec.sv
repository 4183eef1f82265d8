// Closed-form t = 3 decoder of one staircase component code per cycle.
module bfec_bch_dec
  import bfec_pkg::*;
  import bfec_gf_pkg::*;
  import bfec_bch_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_valid,
    input  syn_t     i_syn,
    output logic     o_valid,
    output bch_loc_t o_loc
);

  localparam int unsigned STAGES = 12;

  if (STAGES != BCH_LOC_LAT) begin : g_latency_check
    $error("bfec_bch_dec has %0d stages, BCH_LOC_LAT is %0d", STAGES, BCH_LOC_LAT);
  end

  logic [STAGES:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  // STAGE 1: INPUT CAPTURE
  gf11_t s1_1_r;
  gf11_t s3_1_r;
  gf11_t s5_1_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_1_r <= i_syn[M11-1:0];
      s3_1_r <= i_syn[2*M11-1:M11];
      s5_1_r <= i_syn[3*M11-1:2*M11];
    end
  end

  // STAGE 2: D = S1^3 + S3, E = S1^5 + S5
  gf11_t s1_2_r;
  gf11_t d_2_r;
  gf11_t e_2_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      s1_2_r <= s1_1_r;
      d_2_r  <= gf11_mul(s1_1_r, gf11_frob(s1_1_r, 1)) ^ s3_1_r;
      e_2_r  <= gf11_mul(s1_1_r, gf11_frob(s1_1_r, 2)) ^ s5_1_r;
    end
  end

  // STAGES 3 TO 6: D^1023 = D^(-1/2) AND E^511 = E^(-3/4)
  // Itoh-Tsujii chains, one multiply a stage. D^(5/2) rides alongside.
  gf11_t s1_3_r;
  gf11_t d_3_r;
  gf11_t e_3_r;
  gf11_t d3_3_r;  // D^3
  gf11_t e3_3_r;  // E^3
  gf11_t d52_3_r;  // D^(5/2)
  syn_flags_t flags_3_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      s1_3_r <= s1_2_r;
      d_3_r <= d_2_r;
      e_3_r <= e_2_r;
      d3_3_r <= gf11_mul(gf11_frob(d_2_r, 1), d_2_r);
      e3_3_r <= gf11_mul(gf11_frob(e_2_r, 1), e_2_r);
      d52_3_r <= gf11_mul(gf11_frob(d_2_r, 1), gf11_frob(d_2_r, M11 - 1));
      flags_3_r.s1_zero <= s1_2_r == '0;
      flags_3_r.d_zero <= d_2_r == '0;
      flags_3_r.e_zero <= e_2_r == '0;
    end
  end

  gf11_t s1_4_r;
  gf11_t d_4_r;
  gf11_t e_4_r;
  gf11_t d15_4_r;
  gf11_t e15_4_r;
  gf11_t d52_4_r;
  syn_flags_t flags_4_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      s1_4_r <= s1_3_r;
      d_4_r <= d_3_r;
      e_4_r <= e_3_r;
      d15_4_r <= gf11_mul(gf11_frob(d3_3_r, 2), d3_3_r);
      e15_4_r <= gf11_mul(gf11_frob(e3_3_r, 2), e3_3_r);
      d52_4_r <= d52_3_r;
      flags_4_r <= flags_3_r;
    end
  end

  gf11_t s1_5_r;
  gf11_t e_5_r;
  gf11_t d31_5_r;
  gf11_t e255_5_r;
  gf11_t d52_5_r;
  syn_flags_t flags_5_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      s1_5_r <= s1_4_r;
      e_5_r <= e_4_r;
      d31_5_r <= gf11_mul(gf11_frob(d15_4_r, 1), d_4_r);
      e255_5_r <= gf11_mul(gf11_frob(e15_4_r, 4), e15_4_r);
      d52_5_r <= d52_4_r;
      flags_5_r <= flags_4_r;
    end
  end

  gf11_t s1_6_r;
  gf11_t e_6_r;
  gf11_t d1023_6_r;
  gf11_t e511_6_r;
  gf11_t d52_6_r;
  syn_flags_t flags_6_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      s1_6_r <= s1_5_r;
      e_6_r <= e_5_r;
      d1023_6_r <= gf11_mul(gf11_frob(d31_5_r, 5), d31_5_r);
      e511_6_r <= gf11_mul(gf11_frob(e255_5_r, 1), e_5_r);
      d52_6_r <= d52_5_r;
      flags_6_r <= flags_5_r;
    end
  end

  // STAGE 7: DEPRESSED CUBIC
  // With p = E/D and q = D the locator x^3 + S1 x^2 + s2 x + s3 becomes z^3 + z + r
  // under x = S1 + sqrt(p) z, where sqrt(p) = E^(1/2) D^(-1/2) and r = D^(5/2) E^(-3/2).
  gf11_t s1_7_r;
  gf11_t scale_7_r;  // sqrt(p)
  gf11_t r_7_r;
  syn_flags_t flags_7_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      s1_7_r <= s1_6_r;
      scale_7_r <= gf11_mul(gf11_frob(e_6_r, M11 - 1), d1023_6_r);
      r_7_r <= gf11_mul(d52_6_r, gf11_frob(e511_6_r, 1));
      flags_7_r <= flags_6_r;
    end
  end

  // STAGE 8: ROOTS OF z^3 + z + r
  gf11_t s1_8_r;
  gf11_t scale_8_r;
  cubic_ent_t cubic_8_r;
  syn_flags_t flags_8_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[7]) begin
      s1_8_r <= s1_7_r;
      scale_8_r <= scale_7_r;
      cubic_8_r <= CUBIC_ROM[r_7_r];
      flags_8_r <= flags_7_r;
    end
  end

  // STAGE 9: BACK TO LOCATORS
  gf11_t s1_9_r;
  gf11_t [SC_T-1:0] x_9_r;
  logic split_9_r;
  syn_flags_t flags_9_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[8]) begin
      s1_9_r <= s1_8_r;
      x_9_r[0] <= s1_8_r ^ gf11_mul(scale_8_r, cubic_8_r.z0);
      x_9_r[1] <= s1_8_r ^ gf11_mul(scale_8_r, cubic_8_r.z1);
      x_9_r[2] <= s1_8_r ^ gf11_mul(scale_8_r, cubic_8_r.z0 ^ cubic_8_r.z1);
      split_9_r <= cubic_8_r.split;
      flags_9_r <= flags_8_r;
    end
  end

  // STAGE 10: CLASSIFY AND TAKE LOGS
  // A zero syndrome has S1 = D = E = 0. D = 0 with S1 nonzero is one error exactly when E = 0.
  // D and E nonzero leave a cubic whose three distinct roots are the locators; a zero root
  // among them means s3 = 0 and two errors. Anything else has no pattern of three or fewer.
  logic none_10;
  logic single_10;
  logic cubic_10;
  gf11_t [SC_T-1:0] root_10;
  logic [SC_T-1:0] present_10_r;
  sc_log_ent_t [SC_T-1:0] log_10_r;
  logic bad_10_r;

  always_comb begin
    none_10   = flags_9_r.s1_zero && flags_9_r.d_zero && flags_9_r.e_zero;
    single_10 = !flags_9_r.s1_zero && flags_9_r.d_zero && flags_9_r.e_zero;
    cubic_10  = !flags_9_r.d_zero && !flags_9_r.e_zero && split_9_r;
    root_10   = '0;
    if (single_10) root_10[0] = s1_9_r;
    if (cubic_10) root_10 = x_9_r;
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[9]) begin
      bad_10_r <= !(none_10 || single_10 || cubic_10);
      for (int i = 0; i < SC_T; i++) begin
        present_10_r[i] <= root_10[i] != '0;
        log_10_r[i] <= SC_LOG_ROM[root_10[i]];
      end
    end
  end

  // STAGE 11: ORDER AND FAILURE
  logic [SC_T-1:0] present_11_r;
  logic [SC_T-1:0][SC_POS_W-1:0] pos_11_r;
  logic [SC_T-1:0][SC_T-1:0] below_11_r;  // [i][j]: root j is present and lies before root i
  logic fail_11_r;
  logic [1:0] count_11_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[10]) begin
      present_11_r <= present_10_r;
      fail_11_r <= bad_10_r;
      count_11_r <= 2'($countones(present_10_r));
      for (int i = 0; i < SC_T; i++) begin
        pos_11_r[i] <= log_10_r[i].pos;
        if (present_10_r[i] && !log_10_r[i].kept) fail_11_r <= 1'b1;
        for (int j = 0; j < SC_T; j++) begin
          below_11_r[i][j] <= j != i && present_10_r[j] && log_10_r[j].pos < log_10_r[i].pos;
        end
      end
    end
  end

  // STAGE 12: SORTED RESULT
  bch_loc_t loc_12;
  logic [SC_T-1:0][1:0] rank_12;

  always_comb begin
    loc_12 = '0;
    for (int i = 0; i < SC_T; i++) begin
      rank_12[i] = 2'($countones(below_11_r[i]));
    end
    if (fail_11_r) begin
      loc_12.fail = 1'b1;
    end else begin
      loc_12.count = count_11_r;
      for (int i = 0; i < SC_T; i++) begin
        for (int k = 0; k < SC_T; k++) begin
          if (present_11_r[i] && rank_12[i] == 2'(k)) loc_12.pos[k] |= pos_11_r[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_loc <= '0;
    end else if (valid_r[STAGES-1]) begin
      o_loc <= loc_12;
    end
  end

  assign o_valid = valid_r[STAGES];

`ifndef SYNTHESIS
  // ASSERTIONS
  a_fail_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_loc.fail |-> o_loc.count == '0 && o_loc.pos == '0);

  a_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_loc.count >= 2'd2 |-> o_loc.pos[0] < o_loc.pos[1]
      && (o_loc.count < 2'd3 || o_loc.pos[1] < o_loc.pos[2]));

  a_unused_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_loc.count < 2'd3 |-> o_loc.pos[2] == '0);
`endif

endmodule
