// =============================================================================
// cdm_fe_pkg.sv : front-end sequencer states
// =============================================================================

package cdm_fe_pkg;

  import cdm_pkg::*;

  // Widest word that any front-end stage limits
  localparam int unsigned LIMIT_W = 32;

  // ---------------------------------------------------------------------------
  // Quarter-rate mix
  // ---------------------------------------------------------------------------
  // Multiplier sequence 1, -j, -1, +j
  typedef enum logic [1:0] {
    ROT_ONE       = 2'd0,
    ROT_MINUS_J   = 2'd1,
    ROT_MINUS_ONE = 2'd2,
    ROT_PLUS_J    = 2'd3
  } rotation_e;

  // ---------------------------------------------------------------------------
  // Farrow evaluation
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    HORNER_IDLE = 4'd0,
    HORNER_LOAD = 4'd1,
    HORNER_C0   = 4'd2,
    HORNER_C1   = 4'd3,
    HORNER_C2   = 4'd4,
    HORNER_C3   = 4'd5,
    HORNER_C4   = 4'd6,
    HORNER_C5   = 4'd7,
    HORNER_C6   = 4'd8,
    HORNER_C7   = 4'd9,
    HORNER_C8   = 4'd10,
    HORNER_C9   = 4'd11
  } horner_e;

  // ---------------------------------------------------------------------------
  // In-band gain sample sequence and block loop
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    GAIN_STEP_IDLE          = 5'd0,
    GAIN_STEP_SCALE_RE      = 5'd1,
    GAIN_STEP_SCALE_IM      = 5'd2,
    GAIN_STEP_ROUND_RE      = 5'd3,
    GAIN_STEP_ROUND_IM      = 5'd4,
    GAIN_STEP_LIMIT_IM      = 5'd5,
    GAIN_STEP_SQUARE_RE     = 5'd6,
    GAIN_STEP_SQUARE_IM     = 5'd7,
    GAIN_STEP_POWER_RE      = 5'd8,
    GAIN_STEP_POWER_IM      = 5'd9,
    GAIN_STEP_ACCUMULATE    = 5'd10,
    GAIN_STEP_LOG           = 5'd11,
    GAIN_STEP_ERROR         = 5'd12,
    GAIN_STEP_UPDATE        = 5'd13,
    GAIN_STEP_LIMIT         = 5'd14,
    GAIN_STEP_EXPAND        = 5'd15,
    GAIN_STEP_HOLD_SUM      = 5'd16,
    GAIN_STEP_HOLD_SIZE     = 5'd17,
    GAIN_STEP_HOLD_DECIDE   = 5'd18,
    GAIN_STEP_HOLD_LIMIT    = 5'd19,
    GAIN_STEP_HOLD_INDEX    = 5'd20,
    GAIN_STEP_HOLD_TABLE    = 5'd21,
    GAIN_STEP_HOLD_OPERANDS = 5'd22,
    GAIN_STEP_HOLD_MULTIPLY = 5'd23,
    GAIN_STEP_HOLD_SCALE    = 5'd24,
    GAIN_STEP_HOLD_NORM     = 5'd25
  } gain_step_e;

  // ---------------------------------------------------------------------------
  // NCO sample sequence
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    NCO_STEP_IDLE     = 4'd0,
    NCO_STEP_FOLD     = 4'd1,
    NCO_STEP_TABLE    = 4'd2,
    NCO_STEP_ANGLE    = 4'd3,
    NCO_STEP_RADIAN   = 4'd4,
    NCO_STEP_SLOPE_C  = 4'd5,
    NCO_STEP_SLOPE_S  = 4'd6,
    NCO_STEP_SINE     = 4'd7,
    NCO_STEP_COSINE   = 4'd8,
    NCO_STEP_LIMIT_C  = 4'd9,
    NCO_STEP_MIX_RC   = 4'd10,
    NCO_STEP_MIX_IS   = 4'd11,
    NCO_STEP_MIX_IC   = 4'd12,
    NCO_STEP_SUM_IM   = 4'd13,
    NCO_STEP_ROUND_IM = 4'd14,
    NCO_STEP_OUTPUT   = 4'd15
  } nco_step_e;

  // ---------------------------------------------------------------------------
  // Symmetric saturation
  // ---------------------------------------------------------------------------
  function automatic sample_t saturate(input logic signed [LIMIT_W-1:0] value,
                                       input int signed limit);
    if (value > LIMIT_W'(limit)) begin
      return SAMPLE_W'(limit);
    end else if (value < -LIMIT_W'(limit)) begin
      return -SAMPLE_W'(limit);
    end
    return SAMPLE_W'(value);
  endfunction

endpackage
