// =============================================================================
// cdm_trk_pkg.sv : tracking unit types and sizes
// =============================================================================

package cdm_trk_pkg;

  import cdm_pkg::*;

  // ---------------------------------------------------------------------------
  // Window generator
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_ALIGN,
    WIN_RUN
  } win_state_e;

  // ---------------------------------------------------------------------------
  // Rotator
  // ---------------------------------------------------------------------------
  localparam int unsigned PILOT_W = 8;  // pilot index within a pass

  typedef enum logic [1:0] {
    KIND_PILOT   = 2'd0,
    KIND_VECTOR  = 2'd1,
    KIND_CARRIER = 2'd2,
    KIND_RATE    = 2'd3
  } kind_e;

  // Request tag through the CORDIC
  typedef struct packed {
    kind_e                kind;
    logic                 first;
    logic                 last;
    logic [CARRIER_W-1:0] carrier;
    logic [PILOT_W-1:0]   pilot;
  } rot_tag_t;

  // Carrier waiting for the common phase of its symbol
  typedef struct packed {
    logic                    first;
    logic                    last;
    logic [CARRIER_W-1:0]    carrier;
    logic signed [BIN_W-1:0] centred;
    cplx_t                   data;
  } queued_t;

  // ---------------------------------------------------------------------------
  // Lock detector
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DET_ACQUIRE,
    DET_SETTLE,
    DET_LOCKED
  } det_state_e;

endpackage
