// =============================================================================
// cdm_recip.sv : pipelined reciprocal, mantissa and shift
// =============================================================================

module cdm_recip
  import cdm_recip_pkg::*;
#(
    parameter  int unsigned USER_W  = 1,
    localparam int unsigned VALUE_W = RECIP_VALUE_W,
    localparam int unsigned MANT_W  = RECIP_MANT_W,
    localparam int unsigned SHIFT_W = RECIP_SHIFT_W
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_valid,
    input  logic [VALUE_W-1:0] i_value,
    input  logic [ USER_W-1:0] i_user,
    output logic               o_valid,
    output logic [ MANT_W-1:0] o_mant,
    output logic [SHIFT_W-1:0] o_shift,
    output logic [ USER_W-1:0] o_user
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // 1/i_value = o_mant * 2^-o_shift, with o_mant in [2^15, 2^16].
  localparam int unsigned LZ_W = 5;
  localparam int unsigned SEED_W = 6;
  localparam int unsigned STAGES = RECIP_LATENCY;
  localparam int unsigned STEP_STAGES = 5;
  localparam int unsigned SHIFT_BASE = 47;

  // Seed for the middle of each of 64 intervals of f in [0.5, 1), in Q0.16:
  // 1 / (2 * (129 + 2i) / 256) = 2^23 / (129 + 2i), rounded.
  function automatic logic [MANT_W-1:0] seed_value(input int index);
    return MANT_W'((2 ** 24 / (129 + 2 * index) + 1) / 2);
  endfunction

  // Rounded product in Q2.16 to Q0.16, held below 1
  function automatic logic [MANT_W-1:0] guess_limit(input logic [MANT_W+1:0] value);
    if (value > (MANT_W + 2)'(2 ** MANT_W - 1)) begin
      return '1;
    end
    return value[MANT_W-1:0];
  endfunction

  function automatic logic [LZ_W-1:0] leading_zeros(input logic [VALUE_W-1:0] value);
    logic [LZ_W-1:0] count;
    count = LZ_W'(VALUE_W - 1);
    for (int bit_index = 0; bit_index < VALUE_W; bit_index++) begin
      if (value[bit_index]) begin
        count = LZ_W'(VALUE_W - 1 - bit_index);
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Valid and user pipeline
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] valid_r;
  logic [USER_W-1:0] user_r  [STAGES];
  logic [  LZ_W-1:0] lz_r    [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    user_r[0] <= i_user;
    // Bit 0 never moves the leading one of a nonzero value, so the count
    // needs no zero test
    lz_r[0]   <= leading_zeros(i_value | VALUE_W'(1));
    for (int stage = 1; stage < STAGES; stage++) begin
      user_r[stage] <= user_r[stage-1];
      lz_r[stage]   <= lz_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Normalize
  // ---------------------------------------------------------------------------
  // Zero is taken as one, so it returns the largest mantissa and shift 16.
  logic [VALUE_W-1:0] value_r;
  logic [VALUE_W-1:0] normal_r;
  logic [ MANT_W : 0] frac_round_r;
  logic [ MANT_W-1:0] frac_r;

  always_ff @(posedge i_clk) begin
    value_r <= (i_value == '0) ? VALUE_W'(1) : i_value;
    normal_r <= value_r << lz_r[0];
    frac_round_r <= {1'b0, normal_r[VALUE_W-1-:MANT_W]} + (MANT_W + 1)'(normal_r[VALUE_W-1-MANT_W]);
    frac_r <= frac_round_r[MANT_W] ? '1 : frac_round_r[MANT_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------
  logic [MANT_W-1:0] seed_table  [2 ** SEED_W];
  logic [MANT_W-1:0] frac_seed_r;
  logic [MANT_W-1:0] guess_r     [          3];

  always_comb begin
    for (int index = 0; index < 2 ** SEED_W; index++) begin
      seed_table[index] = seed_value(index);
    end
  end

  always_ff @(posedge i_clk) begin
    frac_seed_r <= frac_r;
    guess_r[0]  <= seed_table[frac_r[MANT_W-2-:SEED_W]];
  end

  // ---------------------------------------------------------------------------
  // Newton-Raphson steps
  // ---------------------------------------------------------------------------
  // g' = g * (2 - 2 f g), with g = 1 / (2f) in Q0.16 and the error term in
  // Q1.15. Each step takes five stages: f g, the error term, g times the
  // error, rounding and saturation.
  localparam logic [2*MANT_W:0] ERROR_BASE = {1'b1, (2 * MANT_W)'(2 ** (MANT_W - 1) - 1)};
  localparam logic [2*MANT_W:0] ROUND_HALF = (2 * MANT_W + 1)'(2 ** (MANT_W - 2));

  logic [2*MANT_W-1:0] product_r   [          2];
  logic [  MANT_W-1:0] error_r     [          2];
  logic [2*MANT_W-1:0] scaled_r    [          2];
  logic [  MANT_W+1:0] rounded_r   [          2];
  logic [  MANT_W-1:0] frac_step_r [STEP_STAGES];
  logic [  MANT_W-1:0] guess_hold_r[          2] [2];
  logic [2*MANT_W : 0] error_wide  [          2];

  for (genvar step = 0; step < 2; step++) begin : g_step
    logic [MANT_W-1:0] frac_in;

    assign frac_in = (step == 0) ? frac_seed_r : frac_step_r[STEP_STAGES-1];

    // 2^16 - round(f g / 2^16), with the rounding folded into 2^32 + 2^15 - 1
    assign error_wide[step] = ERROR_BASE - (2 * MANT_W + 1)'(product_r[step]);

    always_ff @(posedge i_clk) begin
      product_r[step] <= frac_in * guess_r[step];
      guess_hold_r[step][0] <= guess_r[step];

      error_r[step] <= error_wide[step][MANT_W+:MANT_W];
      guess_hold_r[step][1] <= guess_hold_r[step][0];

      scaled_r[step] <= guess_hold_r[step][1] * error_r[step];

      rounded_r[step] <= (MANT_W + 2)'((scaled_r[step] + ROUND_HALF) >> (MANT_W - 1));

      guess_r[step+1] <= guess_limit(rounded_r[step]);
    end
  end

  always_ff @(posedge i_clk) begin
    frac_step_r[0] <= frac_seed_r;
    for (int stage = 1; stage < STEP_STAGES; stage++) begin
      frac_step_r[stage] <= frac_step_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  assign o_valid = valid_r[STAGES-1];
  assign o_user  = user_r[STAGES-1];
  assign o_mant  = guess_r[2];
  assign o_shift = SHIFT_W'(SHIFT_BASE) - SHIFT_W'(lz_r[STAGES-1]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_valid_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        o_valid
    );
  endproperty
  a_valid_known :
  assert property (p_valid_known)
  else $error("cdm_recip: o_valid unknown");

  property p_mant_normal;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_mant[MANT_W-1];
  endproperty
  a_mant_normal :
  assert property (p_mant_normal)
  else $error("cdm_recip: mantissa not normalized");
`endif

endmodule
