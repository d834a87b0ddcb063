// =============================================================================
// cdm_eqm_pkg.sv : equalizer private types
// =============================================================================

package cdm_eqm_pkg;

  import cdm_pkg::*;

  // verilog_format: off
  localparam int unsigned MAG_W          = 16;        // |H| estimate, H units
  localparam int unsigned SUM_W          = 32;        // |H| sum over a symbol
  localparam int unsigned NORM_W         = 4;         // normalizing shift of H
  localparam int unsigned RECIP_W        = 32;
  localparam int unsigned MANT_W         = 16;
  localparam int unsigned SHIFT_W        = 6;
  localparam int unsigned RECIP_DELAY    = cdm_recip_pkg::RECIP_LATENCY;
  localparam int unsigned CSI_DELAY      = 7;         // cdm_eqm_csi latency
  localparam int unsigned FACTOR_DROP    = 13;        // count * mantissa down to 16 bits
  localparam int unsigned LINES          = 4;         // tangents at 0, 15, 30 and 45 degrees
  localparam int unsigned MER_SUM_W      = 48;        // per-symbol signal and error sums
  localparam int unsigned AVG_SUM_W      = 56;        // sums over the averaging window
  localparam int unsigned TERM_W         = 32;        // one cell's squared magnitude
  localparam int unsigned CAR_SUM_W      = 30;        // per-carrier error sum
  localparam int unsigned CELLS_W        = 13;        // data cells in one symbol
  localparam int unsigned AVG_CELLS_W    = 21;        // data cells in the averaging window
  localparam int unsigned AVG_MAX_LOG2   = 8;
  localparam int unsigned CAR_MAX_LOG2   = 10;
  localparam int unsigned LOG_W          = 22;        // log2, Q6.16
  localparam int unsigned LOG_DELAY      = 5;         // cdm_eqm_log latency
  localparam int unsigned DB_DELAY       = 10;        // cdm_eqm_db latency
  localparam int unsigned TERM_DELAY     = 5;         // z to the per-carrier term
  localparam int unsigned CAPTURE_WORDS  = 4096;
  localparam int unsigned CAPTURE_ADDR_W = 12;
  localparam int signed   DB_MAX         = 32767;
  localparam int unsigned CLASSES        = 14;        // CSI classes of the MER sums
  localparam int unsigned CLASS_W        = 4;
  localparam int unsigned CLASS_ACC_W    = 32;        // corrected sum of the class mantissas
  // verilog_format: on

  // Ratio requests of the dB unit
  typedef enum logic [1:0] {
    DB_SYMBOL  = 2'd0,
    DB_AVERAGE = 2'd1,
    DB_CARRIER = 2'd2,
    DB_CLASS   = 2'd3
  } db_tag_e;

  // Lowest CSI of classes 1 to 13, about 2 dB of |H|^2 apart
  localparam logic [CSI_W-1:0] CLASS_EDGE[CLASSES-1] = '{
      8'd6,
      8'd8,
      8'd10,
      8'd12,
      8'd15,
      8'd19,
      8'd23,
      8'd29,
      8'd36,
      8'd46,
      8'd58,
      8'd72,
      8'd91
  };

  // Beat fields carried beside the arithmetic
  typedef struct packed {
    desc_t desc;
    logic  first;
    logic  last;
    cell_e cell_type;
    cplx_t y;
  } eq_side_t;

  // Estimated cell held from its input beat until the next one
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [CARRIER_W-1:0] carrier;
    cell_e                cell_type;
    cplx_t                y;
    cplx_t                h;
    mode_e                mode;
    const_e               constellation;
    logic                 est_valid;
    logic                 seq_break;
    logic [1:0]           interp_set;
  } meas_beat_t;

  // Per-carrier memory word: data seen, scattered pilot seen, error sum
  typedef struct packed {
    logic                 data;
    logic                 pilot;
    logic [CAR_SUM_W-1:0] total;
  } carrier_word_t;

  typedef enum logic [1:0] {
    CARRIER_IDLE  = 2'd0,
    CARRIER_ARMED = 2'd1,
    CARRIER_RUN   = 2'd2
  } carrier_state_e;

  // Capture kinds, as in CAPTURE_CFG.kind
  typedef enum logic [1:0] {
    CAPTURE_CELLS    = 2'd0,
    CAPTURE_ESTIMATE = 2'd1,
    CAPTURE_IMPULSE  = 2'd2
  } capture_kind_e;

  typedef enum logic [1:0] {
    CAPTURE_IDLE  = 2'd0,
    CAPTURE_ARMED = 2'd1,
    CAPTURE_RUN   = 2'd2,
    CAPTURE_FILL  = 2'd3
  } capture_state_e;

endpackage
