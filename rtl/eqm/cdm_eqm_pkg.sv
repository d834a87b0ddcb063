// =============================================================================
// cdm_eqm_pkg.sv : equalizer private types
// =============================================================================

package cdm_eqm_pkg;

  import cdm_pkg::*;

  // verilog_format: off
  localparam int unsigned MAG_W       = 16;  // |H| estimate, H units
  localparam int unsigned SUM_W       = 32;  // |H| sum over a symbol
  localparam int unsigned NORM_W      = 4;   // normalizing shift of H
  localparam int unsigned RECIP_W     = 32;
  localparam int unsigned MANT_W      = 16;
  localparam int unsigned SHIFT_W     = 6;
  localparam int unsigned RECIP_DELAY = 10;  // cdm_recip latency
  localparam int unsigned CSI_DELAY   = 7;   // cdm_eqm_csi latency
  localparam int unsigned FACTOR_DROP = 13;  // count * mantissa down to 16 bits
  localparam int unsigned LINES       = 4;   // tangents at 0, 15, 30 and 45 degrees
  // verilog_format: on

  // Beat fields carried beside the arithmetic
  typedef struct packed {
    desc_t desc;
    logic  first;
    logic  last;
    cell_e cell_type;
    cplx_t y;
  } eq_side_t;

endpackage
