// =============================================================================
// cdm_eqm_log.sv : pipelined base-2 logarithm, Q6.16
// =============================================================================

module cdm_eqm_log
  import cdm_eqm_pkg::*;
  import cdm_eqm_log_pkg::*;
#(
    parameter int unsigned IN_W = AVG_SUM_W
) (
    input  logic             i_clk,
    input  logic [ IN_W-1:0] i_value,
    output logic [LOG_W-1:0] o_log,
    output logic             o_zero
);

  localparam int unsigned POS_W = LOG_W - LOG_FRAC_W;
  localparam int unsigned SLOPE_W = 11;
  localparam int unsigned SPAN_W = LOG_FRAC_W - SEGMENTS_LOG2;

  // ---------------------------------------------------------------------------
  // Leading one
  // ---------------------------------------------------------------------------
  logic [POS_W-1:0] position;
  logic [POS_W-1:0] position_r[LOG_DELAY-1];
  logic             zero_r    [  LOG_DELAY];
  logic [ IN_W-1:0] value_r;

  always_comb begin
    position = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (i_value[bit_index]) begin
        position = POS_W'(bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    value_r       <= i_value;
    position_r[0] <= position;
    zero_r[0]     <= i_value == '0;
    for (int stage = 1; stage < LOG_DELAY - 1; stage++) begin
      position_r[stage] <= position_r[stage-1];
    end
    for (int stage = 1; stage < LOG_DELAY; stage++) begin
      zero_r[stage] <= zero_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Normalize to 1.f
  // ---------------------------------------------------------------------------
  // The leading one and the bits below the 16 of f are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic [      IN_W-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic [LOG_FRAC_W-1:0] fraction_r;

  assign normalized = value_r << (POS_W'(IN_W - 1) - position_r[0]);

  always_ff @(posedge i_clk) begin
    fraction_r <= normalized[IN_W-2-:LOG_FRAC_W];
  end

  // ---------------------------------------------------------------------------
  // Segment and linear interpolation
  // ---------------------------------------------------------------------------
  logic [    LOG_FRAC_W-1:0] base_r       [2];
  logic [       SLOPE_W-1:0] slope_r;
  logic [        SPAN_W-1:0] span_r;
  logic [SLOPE_W+SPAN_W-1:0] rise_r;
  // verilator lint_off UNUSEDSIGNAL
  logic [SLOPE_W+SPAN_W-1:0] rise_rounded;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    base_r[0] <= segment_base(fraction_r[LOG_FRAC_W-1-:SEGMENTS_LOG2]);
    slope_r   <= segment_slope(fraction_r[LOG_FRAC_W-1-:SEGMENTS_LOG2]);
    span_r    <= fraction_r[SPAN_W-1:0];
    rise_r    <= slope_r * span_r;
    base_r[1] <= base_r[0];
  end

  assign rise_rounded = (rise_r + (SLOPE_W + SPAN_W)'(2 ** (SPAN_W - 1))) >> SPAN_W;

  always_ff @(posedge i_clk) begin
    o_log <= {position_r[LOG_DELAY-2], LOG_FRAC_W'(0)} + LOG_W'(base_r[1]) + LOG_W'(rise_rounded);
  end

  assign o_zero = zero_r[LOG_DELAY-1];

endmodule
