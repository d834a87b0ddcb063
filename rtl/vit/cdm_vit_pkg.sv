// =============================================================================
// cdm_vit_pkg.sv : Viterbi decoder private constants
// =============================================================================

package cdm_vit_pkg;

  import cdm_pkg::*;

  // ---------------------------------------------------------------------------
  // Trellis
  // ---------------------------------------------------------------------------
  // A state holds the last six inputs with the newest in bit 5. Destination d
  // is reached with input d[5] from the states (d[4:0], 0) and (d[4:0], 1).
  localparam int unsigned STATES = 64;
  localparam int unsigned STATE_W = 6;
  localparam int unsigned BUTTERFLIES = 8;  // per clock
  localparam int unsigned STEP_CLOCKS = 4;
  localparam int unsigned GEN_X = 'o171;
  localparam int unsigned GEN_Y = 'o133;

  // ---------------------------------------------------------------------------
  // Metrics
  // ---------------------------------------------------------------------------
  // Branch metrics lie in -30..30 and the path metric spread stays below
  // 6 x 60, so 12-bit modulo metrics compare correctly.
  localparam int unsigned BRANCH_W = 7;
  localparam int unsigned METRIC_W = 12;

  typedef logic [METRIC_W-1:0] metric_t;

  // ---------------------------------------------------------------------------
  // Traceback
  // ---------------------------------------------------------------------------
  localparam int unsigned MERGE_DEPTH = 184;
  localparam int unsigned DECODE_LENGTH = 64;
  localparam int unsigned TRACE_LENGTH = MERGE_DEPTH + DECODE_LENGTH;  // 248
  localparam int unsigned SURVIVOR_DEPTH = 512;
  localparam int unsigned SURVIVOR_ADDR_W = $clog2(SURVIVOR_DEPTH);
  localparam int unsigned STEP_W = 9;  // received store index
  localparam int unsigned RECEIVED_DEPTH = 1 << STEP_W;
  localparam int unsigned DECODE_INDEX_W = $clog2(DECODE_LENGTH);
  localparam int unsigned TRACE_INDEX_W = $clog2(TRACE_LENGTH);
  localparam int unsigned TRACE_PHASE = (TRACE_LENGTH - 1) % DECODE_LENGTH;

  // Decoded bits this close to a fully erased pair may be wrong
  localparam int unsigned ERASE_MARGIN = 64;

  // Hard decisions of one received pair
  typedef struct packed {
    logic hard_x;
    logic hard_y;
    logic erase_x;
    logic erase_y;
  } vit_received_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic parity7(logic [6:0] value);
    return ^value;
  endfunction

  // Code bits {x, y} on the branch from state source with input bit
  function automatic logic [1:0] branch_code(logic [STATE_W-1:0] source, logic input_bit);
    logic [6:0] register;
    register = {input_bit, source};
    return {parity7(register & 7'(GEN_X)), parity7(register & 7'(GEN_Y))};
  endfunction

endpackage
