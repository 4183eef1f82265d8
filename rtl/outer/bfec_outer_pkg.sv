// Field maps, constant tables and internal types of the outer decoder.
package bfec_outer_pkg;
  import bfec_pkg::*;
  import bfec_gf_pkg::*;

  localparam int unsigned PAIR_BITS = ROWS_PER_CYCLE * INFO_COLS;  // 958 bits a cycle
  localparam int unsigned PAIRS_PER_CW = OUTER_ROWS / ROWS_PER_CYCLE;
  localparam int unsigned PAIR_IN_CW_W = $clog2(PAIRS_PER_CW);
  localparam int unsigned CW_W = $clog2(OUTER_CW);
  localparam int unsigned NSYN = OUTER_T;  // S1, S3, S5, S7
  localparam int unsigned DEG_W = 3;  // register length 0..7
  localparam int unsigned OUTER_EXP_MAX = OUTER_N - 1;  // largest locator exponent of a kept bit
  localparam int unsigned SLOTS = OUTER_T;  // solutions of one codeword in the root lane
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned RSQRT_LAT = 5;
  localparam int unsigned LOG_LAT = 8;
  localparam int unsigned ELIM_PER_STAGE = 2;  // elimination steps per affine solver stage

  // TYPES
  typedef gf14_t [M14-1:0] gf14_mat_t;  // column i is the image of alpha^i
  typedef gf14_mat_t [M14-1:0] gf14_frob_t;  // entry k maps x to x^(2^k)
  typedef gf14_t [NSYN-1:0] outer_syn_t;  // entry j is S(2j+1)
  typedef gf14_t [OUTER_T:0] outer_poly_t;  // entry i is the coefficient of x^i

  // Syndrome of one codeword
  typedef struct packed {
    logic [CW_W-1:0] cw;
    outer_syn_t syn;
  } outer_cw_syn_t;

  // Error locator from the key equation, Lambda(x) = prod(1 + X x) up to a nonzero factor
  typedef struct packed {
    logic [CW_W-1:0] cw;
    logic [DEG_W-1:0] deg;  // register length L
    outer_poly_t lambda;
  } outer_locator_t;

  // Inversionless Berlekamp-Massey state. The correction polynomial is kept already
  // multiplied by x, so an iteration is lambda' = gamma lambda + delta corr.
  typedef struct packed {
    logic [CW_W-1:0] cw;
    gf14_t [2*OUTER_T:1] s;  // S1..S8
    outer_poly_t lambda;
    outer_poly_t corr;
    gf14_t gamma;
    logic [DEG_W-1:0] len;
  } bm_state_t;

  // Solution set z0 + span(k1, k2) of the affine equation, and what maps it back to locators
  typedef struct packed {
    logic [CW_W-1:0] cw;
    logic fail;  // degree, rank or consistency already rules out a decode
    logic [DEG_W-1:0] deg;
    logic [1:0] dim;  // solutions are z0 + span of the first dim kernel vectors
    logic shifted;  // locator is shift + 1/z, otherwise z
    gf14_t shift;
    gf14_t lead;  // Lambda_0 and Lambda_1, which mark the extra root of degree 2
    gf14_t next;
    gf14_t z0;
    gf14_t k1;
    gf14_t k2;
  } outer_roots_t;

  // What the affine solver carries beside the equation
  typedef struct packed {
    logic [CW_W-1:0] cw;
    logic [DEG_W-1:0] deg;
    logic deg_ok;  // Lambda_deg is nonzero
    logic shifted;
    gf14_t shift;
    gf14_t lead;
    gf14_t next;
  } affine_ctx_t;

  // Column elimination state: pairs (v, w = L(v)) and the particular solution (u, r = D + L(u))
  typedef struct packed {
    logic [M14-1:0] used;
    gf14_t [M14-1:0] v;
    gf14_t [M14-1:0] w;
    gf14_t u;
    gf14_t r;
  } affine_state_t;

  // What every solution carries down the root lane
  typedef struct packed {
    logic [CW_W-1:0] cw;
    logic fail;
    logic [DEG_W-1:0] deg;
    logic [SLOT_W-1:0] slot;
    logic ok;  // a solution that is a locator of the codeword
  } lane_tag_t;

  // Bit position of a locator
  typedef struct packed {
    logic kept;  // locator is alpha^e with e <= 15327
    logic [OUTER_POS_W-1:0] pos;  // 15327 - e
  } outer_log_ent_t;

  typedef logic [PAIR_BITS-1:0] pair_mask_t;
  typedef gf14_t [NSYN-1:0] syn_step_t;

  // DISCRETE LOG BY SUBGROUPS
  // 16383 = 3 x 43 x 127. x^(16383/m) lies in the subgroup of order m, where a table of m
  // entries gives e mod m, and the three residues are joined by the Chinese remainder theorem.
  localparam int unsigned LOG_MODS = 3;
  localparam int unsigned LOG_MOD[LOG_MODS] = '{3, 43, 127};
  localparam int unsigned LOG_MOD_MAX = 127;
  typedef gf14_t [LOG_MOD_MAX-1:0] log_powers_t;
  typedef logic [OUTER_POS_W-1:0] log_term_t;
  typedef log_term_t [LOG_MOD_MAX-1:0] log_terms_t;

  // BIT k OF A FIELD ELEMENT
  function automatic logic gf14_bit(input gf14_t x, input int unsigned k);
    return |(x & (gf14_t'(1) << k));
  endfunction

  // TABLE BUILDERS
  function automatic gf14_frob_t build_frob14();
    gf14_frob_t frob;
    gf14_t col;
    for (int i = 0; i < M14; i++) begin
      col = gf14_alpha_pow(i);
      for (int k = 0; k < M14; k++) begin
        frob[k][i] = col;
        col = gf14_mul(col, col);
      end
    end
    return frob;
  endfunction

  // Bit l of a row pair (row 0 columns 0..478, then row 1) adds alpha^((2j+1)(957-l)) to
  // S(2j+1). The mask holds the bits l that reach bit b of that syndrome.
  function automatic pair_mask_t build_syn_mask(input int unsigned j, input int unsigned b);
    pair_mask_t mask;
    gf14_t beta;
    gf14_t x;
    beta = gf14_alpha_pow(2 * j + 1);
    x = M14'(1);
    for (int l = PAIR_BITS - 1; l >= 0; l--) begin
      mask[l] = gf14_bit(x, b);
      x = gf14_mul(x, beta);
    end
    return mask;
  endfunction

  // alpha^((2j+1) 958), the Horner factor from one row pair to the next
  function automatic syn_step_t build_syn_step();
    syn_step_t step;
    for (int j = 0; j < NSYN; j++) step[j] = gf14_alpha_pow((2 * j + 1) * PAIR_BITS);
    return step;
  endfunction

  // Powers g^k of the subgroup generator g = alpha^(16383/m)
  function automatic log_powers_t build_log_powers(input int unsigned m);
    log_powers_t powers;
    gf14_t g;
    powers = '0;
    g = gf14_alpha_pow(ORDER14 / m);
    powers[0] = M14'(1);
    for (int k = 1; k < m; k++) powers[k] = gf14_mul(powers[k-1], g);
    return powers;
  endfunction

  // Term of residue k in (15327 - e) mod 16383. The first modulus also carries the 15327.
  function automatic log_terms_t build_log_terms(input int unsigned m, input bit offset);
    log_terms_t  terms;
    int unsigned cofactor;
    int unsigned weight;
    terms = '0;
    cofactor = ORDER14 / m;
    weight = 0;
    for (int w = 1; w < m; w++) begin
      if ((cofactor * w) % m == 1) weight = cofactor * w;
    end
    for (int k = 0; k < m; k++) begin
      terms[k] = OUTER_POS_W'(((offset ? OUTER_EXP_MAX : 0) + ORDER14 - (k * weight) % ORDER14)
                             % ORDER14);
    end
    return terms;
  endfunction

  // TABLES
  localparam gf14_frob_t FROB14 = build_frob14();
  localparam syn_step_t SYN_STEP = build_syn_step();

  // FIELD MAPS
  // x^(2^k) as an XOR network
  function automatic gf14_t gf14_frob(input gf14_t x, input int unsigned k);
    gf14_t acc;
    acc = '0;
    for (int i = 0; i < M14; i++) begin
      if (x[i]) acc ^= FROB14[k][i];
    end
    return acc;
  endfunction

  // One step of column elimination on output bit j. The lowest unused column with bit j set
  // becomes the pivot; it clears bit j from every other unused column and from the residual.
  function automatic affine_state_t affine_step(input affine_state_t s, input int unsigned j);
    affine_state_t n;
    logic [M14-1:0] cand;
    logic [M14-1:0] pick;
    logic found;
    gf14_t pv;
    gf14_t pw;
    n = s;
    found = 1'b0;
    pick = '0;
    pv = '0;
    pw = '0;
    for (int i = 0; i < M14; i++) cand[i] = !s.used[i] && gf14_bit(s.w[i], j);
    for (int i = 0; i < M14; i++) begin
      if (cand[i] && !found) begin
        pick[i] = 1'b1;
        found   = 1'b1;
      end
    end
    for (int i = 0; i < M14; i++) begin
      if (pick[i]) begin
        pv |= s.v[i];
        pw |= s.w[i];
      end
    end
    for (int i = 0; i < M14; i++) begin
      if (cand[i] && !pick[i]) begin
        n.v[i] = s.v[i] ^ pv;
        n.w[i] = s.w[i] ^ pw;
      end
    end
    if (gf14_bit(s.r, j)) begin
      n.u = s.u ^ pv;
      n.r = s.r ^ pw;
    end
    n.used = s.used | pick;
    return n;
  endfunction

endpackage
