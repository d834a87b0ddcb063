// =============================================================================
// cdm_tps_pkg.sv : TPS decoder constants and symbol result
// =============================================================================

package cdm_tps_pkg;

  import cdm_pkg::*;

  // ---------------------------------------------------------------------------
  // Differential decision
  // ---------------------------------------------------------------------------
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned PRODUCT_SHIFT = 8;  // keeps 68 terms inside 32 bits
  localparam int unsigned TERM_W = PRODUCT_W - PRODUCT_SHIFT + 1;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned CELL_COUNT_W = 7;  // beats of one symbol, saturating

  // ---------------------------------------------------------------------------
  // Frame
  // ---------------------------------------------------------------------------
  localparam int unsigned SYNC_LAST = TPS_SYNC_W;  // symbol of s16
  localparam int unsigned FRAME_LAST = SYMBOLS_PER_FRAME - 1;  // symbol of s67
  localparam int unsigned RUN_W = 7;  // consecutive decisions, saturating at 67
  localparam int unsigned SUM_W = SYM_IDX_W + 2;  // index plus a sequence step

  // One result per closed symbol, differential decision to frame logic
  typedef struct packed {
    logic             decided;         // the symbol and its predecessor were whole
    logic             bit_value;       // 1 when the sum is negative
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] step;            // seq minus the previous closed symbol's seq
    logic             pilot_phase_ok;
    logic [1:0]       pilot_phase;     // sym_idx modulo 4 from the estimator
  } tps_symbol_t;

  // Frame logic steps of one closed symbol
  typedef enum logic [1:0] {
    STEP_IDLE   = 2'd0,
    STEP_REDUCE = 2'd1,
    STEP_UPDATE = 2'd2
  } frame_step_e;

  // Frame sync
  typedef enum logic [1:0] {
    SYNC_HUNT  = 2'd0,
    SYNC_CHECK = 2'd1,
    SYNC_HELD  = 2'd2
  } frame_sync_e;

endpackage
