// Galois fields and BCH generator polynomials of the staircase and outer codes.
package bfec_gf_pkg;

  // GF(2^11), x^11 + x^2 + 1
  localparam int unsigned M11 = 11;
  localparam logic [M11:0] POLY11 = 12'h805;
  localparam int unsigned ORDER11 = 2047;

  // GF(2^14), x^14 + x^10 + x^6 + x + 1
  localparam int unsigned M14 = 14;
  localparam logic [M14:0] POLY14 = 15'h4443;
  localparam int unsigned ORDER14 = 16383;

  // Staircase component code: shortened BCH(2047,2014), t = 3, g = m1 m3 m5.
  // Position p of a component code (0..1023) is the coefficient of x^(1023-p).
  localparam logic [32:0] MIN11_1 = 33'h805;
  localparam logic [32:0] MIN11_3 = 33'h925;
  localparam logic [32:0] MIN11_5 = 33'h88d;
  localparam logic [33:0] GEN_SC = 34'h2_6f8a_6e7d;

  // Outer code: shortened BCH(16383,16327), t = 4, g = m1 m3 m5 m7.
  // Bit i of an outer codeword (0..15327, row-major) is the coefficient of x^(15327-i).
  localparam logic [56:0] GEN_OUTER = 57'h142_74b3_22a2_25b3;

  typedef logic [M11-1:0] gf11_t;
  typedef logic [M14-1:0] gf14_t;

  function automatic gf11_t gf11_mul(input gf11_t a, input gf11_t b);
    logic [M11-1:0] acc;
    logic [M11-1:0] x;
    acc = '0;
    x = a;
    for (int i = 0; i < M11; i++) begin
      if (b[i]) acc ^= x;
      x = x[M11-1] ? ((x << 1) ^ POLY11[M11-1:0]) : (x << 1);
    end
    return acc;
  endfunction

  function automatic gf14_t gf14_mul(input gf14_t a, input gf14_t b);
    logic [M14-1:0] acc;
    logic [M14-1:0] x;
    acc = '0;
    x = a;
    for (int i = 0; i < M14; i++) begin
      if (b[i]) acc ^= x;
      x = x[M14-1] ? ((x << 1) ^ POLY14[M14-1:0]) : (x << 1);
    end
    return acc;
  endfunction

  // alpha^e by square and multiply, for constant tables
  function automatic gf11_t gf11_alpha_pow(input int unsigned e);
    gf11_t result;
    gf11_t base;
    int unsigned k;
    result = 11'd1;
    base = 11'd2;
    k = e % ORDER11;
    while (k != 0) begin
      if (k[0]) result = gf11_mul(result, base);
      base = gf11_mul(base, base);
      k = k >> 1;
    end
    return result;
  endfunction

  function automatic gf14_t gf14_alpha_pow(input int unsigned e);
    gf14_t result;
    gf14_t base;
    int unsigned k;
    result = 14'd1;
    base = 14'd2;
    k = e % ORDER14;
    while (k != 0) begin
      if (k[0]) result = gf14_mul(result, base);
      base = gf14_mul(base, base);
      k = k >> 1;
    end
    return result;
  endfunction

  // Syndrome column of component-code position p: {S5, S3, S1} contributions.
  function automatic logic [32:0] sc_h(input int unsigned p);
    int unsigned e;
    e = 1023 - p;
    return {gf11_alpha_pow(5 * e), gf11_alpha_pow(3 * e), gf11_alpha_pow(e)};
  endfunction

endpackage
