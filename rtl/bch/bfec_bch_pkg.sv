// Field maps and constant tables of the staircase component decoder.
package bfec_bch_pkg;
  import bfec_pkg::*;
  import bfec_gf_pkg::*;

  localparam int unsigned FIELD11 = 1 << M11;
  localparam int unsigned KEPT_EXP_MAX = SC_N - 1;  // largest locator exponent of a kept bit

  // TYPES
  typedef gf11_t [M11-1:0] gf11_mat_t;  // column i is the image of alpha^i
  typedef gf11_mat_t [M11-1:0] gf11_frob_t;  // entry k maps x to x^(2^k)

  // Syndrome flags carried from stage 3 to the classifier
  typedef struct packed {
    logic s1_zero;
    logic d_zero;
    logic e_zero;
  } syn_flags_t;

  // Roots of z^3 + z + r, indexed by r.
  typedef struct packed {
    logic split;  // three distinct roots in the field
    gf11_t z1;
    gf11_t z0;  // third root is z0 ^ z1
  } cubic_ent_t;

  // Component-code position of a locator, indexed by the locator value.
  typedef struct packed {
    logic kept;  // locator is alpha^e with e <= 1023
    logic [SC_POS_W-1:0] pos;  // 1023 - e
  } sc_log_ent_t;

  typedef cubic_ent_t [FIELD11-1:0] cubic_rom_t;
  typedef sc_log_ent_t [FIELD11-1:0] sc_log_rom_t;

  // TABLE BUILDERS
  function automatic gf11_frob_t build_frob11();
    gf11_frob_t frob;
    gf11_t col;
    for (int i = 0; i < M11; i++) begin
      col = gf11_alpha_pow(i);
      for (int k = 0; k < M11; k++) begin
        frob[k][i] = col;
        col = gf11_mul(col, col);
      end
    end
    return frob;
  endfunction

  function automatic cubic_rom_t build_cubic_rom();
    cubic_rom_t rom;
    logic [FIELD11-1:0][1:0] seen;
    gf11_t r;
    for (int z = 0; z < FIELD11; z++) begin
      rom[z]  = '0;
      seen[z] = '0;
    end
    for (int z = 0; z < FIELD11; z++) begin
      r = gf11_mul(gf11_mul(M11'(z), M11'(z)), M11'(z)) ^ M11'(z);
      case (seen[r])
        2'd0: rom[r].z0 = M11'(z);
        2'd1: rom[r].z1 = M11'(z);
        default: rom[r].split = 1'b1;
      endcase
      seen[r] = seen[r] + 2'd1;
    end
    return rom;
  endfunction

  function automatic sc_log_rom_t build_sc_log_rom();
    sc_log_rom_t rom;
    gf11_t x;
    for (int i = 0; i < FIELD11; i++) begin
      rom[i] = '0;
    end
    x = M11'(1);
    for (int e = 0; e <= KEPT_EXP_MAX; e++) begin
      rom[x].kept = 1'b1;
      rom[x].pos  = SC_POS_W'(KEPT_EXP_MAX - e);
      x           = gf11_mul(x, M11'(2));
    end
    return rom;
  endfunction

  // TABLES
  localparam gf11_frob_t FROB11 = build_frob11();
  localparam cubic_rom_t CUBIC_ROM = build_cubic_rom();
  localparam sc_log_rom_t SC_LOG_ROM = build_sc_log_rom();

  // FIELD MAPS
  // x^(2^k) as an XOR network
  function automatic gf11_t gf11_frob(input gf11_t x, input int unsigned k);
    gf11_t acc;
    acc = '0;
    for (int i = 0; i < M11; i++) begin
      if (x[i]) acc ^= FROB11[k][i];
    end
    return acc;
  endfunction

endpackage
