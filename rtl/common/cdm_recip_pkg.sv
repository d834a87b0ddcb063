// =============================================================================
// cdm_recip_pkg.sv : reciprocal formats and latency
// =============================================================================

package cdm_recip_pkg;

  // verilog_format: off
  localparam int unsigned RECIP_VALUE_W = 32;
  localparam int unsigned RECIP_MANT_W  = 16;
  localparam int unsigned RECIP_SHIFT_W = 6;
  localparam int unsigned RECIP_LATENCY = 15;   // i_valid to o_valid, clocks
  // verilog_format: on

endpackage
