// Inner (288,256) QC-LDPC code: base matrix, line order and decoder arithmetic.
package bfec_ldpc_pkg;

  import bfec_pkg::*;

  // BASE MATRIX: H = [C0 .. C7 | I], Ci = P^A + P^(A+D), Z = 32
  localparam int unsigned Z = 32;
  localparam int unsigned CIRCS = 8;
  localparam int unsigned ROW_WEIGHT = 2 * CIRCS + 1;
  localparam int unsigned LAYERS = 2;  // even checks, odd checks
  localparam int unsigned LAYER_CHECKS = Z / LAYERS;
  localparam int unsigned ITERATIONS = 3;

  typedef int unsigned shift_t[CIRCS];
  localparam shift_t SHIFT_A = '{12, 31, 6, 24, 18, 31, 1, 20};
  localparam shift_t SHIFT_D = '{9, 11, 13, 15, 5, 3, 7, 1};

  // ARITHMETIC
  localparam int unsigned MAG_W = 5;  // check-node magnitudes saturate at 31
  localparam int unsigned POST_MAX = 127;
  localparam int unsigned SLOT_W = $clog2(ROW_WEIGHT);

  // LINE ORDER
  // Information bit k (block column offset within the half row) is line position k
  // for k < 128 and k + 32 above; the 32 parity bits sit at line positions 128..159.
  // Inside each half, consecutive positions walk across the eight circulants.
  localparam int unsigned HALF_INFO = INNER_K / 2;
  localparam int unsigned PARITY_LINE = HALF_INFO;

  function automatic int unsigned info_circ(input int unsigned k);
    return (k % HALF_INFO) % CIRCS;
  endfunction

  function automatic int unsigned info_offset(input int unsigned k);
    return (k / HALF_INFO) * (Z / 2) + (k % HALF_INFO) / CIRCS;
  endfunction

  function automatic int unsigned info_index(input int unsigned circ, input int unsigned offset);
    return (offset / (Z / 2)) * HALF_INFO + (offset % (Z / 2)) * CIRCS + circ;
  endfunction

  function automatic int unsigned info_line(input int unsigned k);
    return (k < HALF_INFO) ? k : k + Z;
  endfunction

  // Information bit in slot s (0..15) of check i; slot 16 is parity bit i.
  // Slots 2q and 2q+1 hold circulant q at offsets i+A and i+A+D.
  function automatic int unsigned check_info(input int unsigned check, input int unsigned slot);
    int unsigned circ;
    int unsigned offset;
    circ = slot / 2;
    offset = (check + SHIFT_A[circ] + (slot % 2) * SHIFT_D[circ]) % Z;
    return info_index(circ, offset);
  endfunction

endpackage
