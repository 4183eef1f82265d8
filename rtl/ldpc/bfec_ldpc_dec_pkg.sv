// Inner decoder pipeline shape, message types and code-order index maps.
package bfec_ldpc_dec_pkg;

  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;

  // PIPELINE
  localparam int unsigned LAYER_STAGES = ITERATIONS * LAYERS;
  localparam int unsigned STAGE_CYCLES = 4;  // Q, lower tree, upper tree, update
  localparam int unsigned LATENCY = 1 + LAYER_STAGES * STAGE_CYCLES;
  localparam int unsigned SYNDROME_CYCLES = 3;  // parity, group counts, total

  // CHECK NODE
  localparam int unsigned SLOTS = ROW_WEIGHT;
  localparam int unsigned PARITY_SLOT = SLOTS - 1;
  localparam int unsigned QMAG_W = POST_W - 1;
  localparam int unsigned TREE_LEVELS = $clog2(SLOTS);
  localparam int unsigned TREE_SPLIT = 2;  // whole levels before the tree register
  localparam int unsigned TREE_NODES = (SLOTS + (1 << TREE_SPLIT) - 1) >> TREE_SPLIT;

  typedef logic [MAG_W-1:0] mag_t;

  // Q in sign-magnitude form, never negative zero
  typedef struct packed {
    logic neg;
    logic [QMAG_W-1:0] mag;
  } smag_t;

  // check message kept for the next iteration, magnitudes already normalized
  typedef struct packed {
    logic [SLOTS-1:0] sign;
    logic [SLOT_W-1:0] idx;  // slot that receives mag2
    mag_t mag2;
    mag_t mag1;
  } msg_t;

  // CODE ORDER
  // Posteriors are held by code bit: information bit k at k, parity bit i at INNER_K + i.

  function automatic int unsigned code_line(input int unsigned code_bit);
    return (code_bit < INNER_K) ? info_line(code_bit) : PARITY_LINE + code_bit - INNER_K;
  endfunction

  function automatic int unsigned slot_bit(input int unsigned check, input int unsigned slot);
    return (slot < PARITY_SLOT) ? check_info(check, slot) : INNER_K + check;
  endfunction

endpackage
