// =============================================================================
// cdm_acq_log2.sv : pipelined base-2 logarithm, Q5.8
// =============================================================================

module cdm_acq_log2
  import cdm_acq_pkg::*;
#(
    parameter int unsigned IN_W = 32
) (
    input  logic             i_clk,
    input  logic [ IN_W-1:0] i_value,
    output logic [LOG_W-1:0] o_log
);

  localparam int unsigned EXP_W = 5;

  // ---------------------------------------------------------------------------
  // Leading one and normalization
  // ---------------------------------------------------------------------------
  logic [EXP_W-1:0] exponent;
  // The leading one and the bits below the mantissa are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic [ IN_W-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic [EXP_W-1:0] exponent_r;
  logic [      8:0] mantissa_r;

  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (i_value[bit_index]) exponent = EXP_W'(bit_index);
    end
  end

  assign normalized = i_value << (EXP_W'(IN_W - 1) - exponent);

  always_ff @(posedge i_clk) begin
    exponent_r <= exponent;
    mantissa_r <= {1'b0, normalized[IN_W-2-:8]};
  end

  // ---------------------------------------------------------------------------
  // Mantissa correction
  // ---------------------------------------------------------------------------
  // log2(1 + f) is taken as f + 11/32 * f * (1 - f), within 0.006 of the
  // true value.
  logic [      8:0] complement;
  logic [     17:0] bend_r;
  logic [EXP_W-1:0] exponent_d_r  [2];
  logic [      7:0] mantissa_d_r  [2];
  // verilator lint_off UNUSEDSIGNAL
  logic [     20:0] bend_scaled_r;
  // verilator lint_on UNUSEDSIGNAL

  assign complement = 9'd256 - mantissa_r;

  always_ff @(posedge i_clk) begin
    bend_r          <= 18'(mantissa_r) * 18'(complement);
    bend_scaled_r   <= 21'(bend_r) * 21'd11;
    exponent_d_r[0] <= exponent_r;
    exponent_d_r[1] <= exponent_d_r[0];
    mantissa_d_r[0] <= mantissa_r[7:0];
    mantissa_d_r[1] <= mantissa_d_r[0];
  end

  always_ff @(posedge i_clk) begin
    o_log <= {1'b0, exponent_d_r[1], mantissa_d_r[1]} + LOG_W'(bend_scaled_r[20:13]);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // checked four clocks after a known input, since the pipeline has no reset
  property p_log_range;
    @(posedge i_clk) !$isunknown(
        i_value
    ) |-> ##4 32'(o_log) < (IN_W << LOG_FRAC_W);
  endproperty
  a_log_range :
  assert property (p_log_range)
  else $error("cdm_acq_log2: result beyond the input width");
`endif

endmodule
