// =============================================================================
// cdm_fe_gain.sv : in-band digital gain loop
// =============================================================================

module cdm_fe_gain
  import cdm_pkg::*;
  import cdm_fe_pkg::*;
  import cdm_fe_coef_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_valid,
    input  cplx_t                          i_data,
    input  logic        [            11:0] i_target,
    input  mode_e                          i_mode,
    input  logic                           i_window_start,
    input  logic                           i_hold,
    input  logic        [             7:0] i_band,
    input  logic        [             7:0] i_hyst,
    input  logic                           i_tuner_step,
    input  logic signed [    AGC_GAIN_W:0] i_tuner_delta,
    input  logic                           i_tuner_busy,
    output logic                           o_tuner_allow,
    output logic                           o_bb_step,
    output logic                           o_valid,
    output cplx_t                          o_data,
    output logic                           o_step,
    output logic        [GAIN_RATIO_W-1:0] o_ratio,
    output logic        [GAIN_RATIO_W-1:0] o_inverse
);

  // Gain as a base-2 logarithm, 4 integer and 12 fraction bits
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC_W = 12;
  localparam int unsigned LOG_W = GAIN_FRAC_W + 6;
  localparam int unsigned MANT_W = SAMPLE_W;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned FAST_BLOCK_LOG2 = 10;
  localparam int unsigned SLOW_BLOCK_LOG2 = 14;
  localparam int unsigned FAST_BLOCKS = 4;
  localparam int unsigned FAST_SHIFT = 1;
  localparam int unsigned SLOW_SHIFT = 2;
  localparam int signed DEADBAND = 2 ** GAIN_FRAC_W / 32;
  localparam int signed GAIN_MAX = 2 ** (GAIN_W - 1) - 1;
  localparam int signed GAIN_MIN = -(2 ** (GAIN_W - 1));
  localparam int signed OUT_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int unsigned TARGET_OCTAVES = 6;
  localparam int unsigned WINDOW_COUNT_W = FFT_ADDR_W + 1;
  localparam int unsigned GAP_FIRST = 1;
  localparam int unsigned GAP_MARGIN = 4;
  // Held steps measure the level in 1/4096 dB. An octave of power is 12331
  // such units, and the target is 64 times the squared field. A step of
  // 1/16 dB is 10885/256 of the 2^-12 octaves of amplitude in gain_log_r.
  localparam int unsigned DB_W = 20;
  localparam int signed DB_OCTAVE = 12331;
  localparam int signed DB_TARGET_OFFSET = 6 * 12331;
  localparam int unsigned DB_PER_LEVEL_LOG2 = 8;
  localparam int unsigned DB_PER_BAND_LOG2 = 6;
  localparam int signed LOG_STEP_SCALE = 10885;
  localparam int unsigned STEP_SPACING = 8;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned LEVEL_ROUND_W = 16;
  localparam int unsigned MANT_NORM = 2 ** (MANT_W - 2);

  gain_step_e                        step_r;
  sample_t                           sample_im_r;
  cplx_t                             scaled_r;
  logic signed [      PRODUCT_W-1:0] shifted_re_r;
  logic signed [      PRODUCT_W-1:0] shifted_im_r;
  logic signed [      PRODUCT_W-1:0] product_r;
  logic signed [       SAMPLE_W-1:0] operand_a_r;
  logic signed [       SAMPLE_W-1:0] operand_b_r;
  logic        [               31:0] power_r;
  logic        [               31:0] block_power_r;
  logic        [SLOW_BLOCK_LOG2-1:0] block_count_r;
  logic                              block_last;
  logic        [               31:0] power_share;
  logic        [                2:0] fast_count_r;
  logic        [               23:0] target_square_r;
  logic        [          LOG_W-1:0] log_measured_r;
  logic        [          LOG_W-1:0] target_log_r;
  logic        [          LOG_W-1:0] log_target_r;
  logic signed [            LOG_W:0] error_r;
  logic signed [         GAIN_W-1:0] gain_log_r;
  logic signed [          LOG_W+1:0] gain_sum_r;
  logic                              gain_move_r;
  logic signed [          LOG_W+1:0] gain_nxt;
  logic signed [            LOG_W:0] gain_step;
  logic        [         MANT_W-1:0] mantissa_r;
  logic        [                4:0] shift_r;
  logic        [         MANT_W-1:0] new_mantissa_r;
  logic        [                4:0] new_shift_r;
  logic                              pending_r;
  logic        [ WINDOW_COUNT_W-1:0] window_count_r;
  logic        [ WINDOW_COUNT_W-1:0] useful;
  logic                              gap;
  logic                              apply;
  logic signed [           DB_W-1:0] inner_limit_r;
  logic signed [           DB_W-1:0] outer_limit_r;
  logic        [                4:0] db_msb_r;
  logic        [                6:0] db_mantissa_r;
  logic signed [           DB_W-1:0] db_octaves_r;
  logic signed [           DB_W-1:0] db_fraction_r;
  logic signed [           DB_W-1:0] db_sum_r;
  logic signed [           DB_W-1:0] hold_error_r;
  logic signed [           DB_W-1:0] target_db_r;
  logic signed [           DB_W-1:0] target_octaves_r;
  logic signed [           DB_W-1:0] target_fraction_r;
  logic        [                4:0] target_msb_r;
  logic        [                6:0] target_mantissa_r;
  logic                              outside_inner;
  logic                              outside_outer;
  logic                              hold_move;
  logic                              holding_r;
  logic                              follow_wait_r;
  logic                              follow_r;
  logic signed [  LEVEL_ROUND_W-1:0] level_rounded_r;
  logic signed [        LEVEL_W-1:0] level_r;
  logic        [        INDEX_W-1:0] ratio_index_r;
  logic        [        INDEX_W-1:0] inverse_index_r;
  logic        [   GAIN_RATIO_W-1:0] ratio_r;
  logic        [   GAIN_RATIO_W-1:0] inverse_r;
  logic signed [       LEVEL_W+14:0] log_delta_r;
  logic        [           MANT_W:0] held_mantissa_r;
  logic                              hold_pending_r;
  logic        [                3:0] windows_since_r;
  logic                              spaced;
  logic                              tuner_step_r;
  logic        [        INDEX_W-1:0] tuner_index_r;
  logic        [        INDEX_W-1:0] tuner_inverse_index_r;

  // Integer log2 with the next fraction bits read straight from the mantissa
  function automatic logic [LOG_W-1:0] log2_approx(input logic [31:0] value);
    logic [ 4:0] msb;
    // verilator lint_off UNUSEDSIGNAL
    // The leading one and the bits below the fraction fall away
    logic [31:0] normal;
    // verilator lint_on UNUSEDSIGNAL
    msb = '0;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        msb = 5'(i);
      end
    end
    normal = value << (5'd31 - msb);
    return {1'b0, msb, normal[30-:GAIN_FRAC_W]};
  endfunction

  function automatic logic [4:0] leading_one(input logic [31:0] value);
    leading_one = '0;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        leading_one = 5'(i);
      end
    end
  endfunction

  // Seven bits below the leading one, which index the logarithm table
  function automatic logic [6:0] mantissa_bits(input logic [31:0] value, input logic [4:0] msb);
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] normal;
    // verilator lint_on UNUSEDSIGNAL
    normal = value << (~msb);
    return normal[30-:7];
  endfunction

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  // Each operand pair is registered in the step before its multiply, so no
  // select sits in front of the multiplier.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      operand_a_r <= '0;
      operand_b_r <= '0;
    end else begin
      unique case (step_r)
        GAIN_STEP_IDLE: begin
          operand_a_r <= i_data.re;
          operand_b_r <= $signed(mantissa_r);
        end
        GAIN_STEP_SCALE_RE: begin
          operand_a_r <= sample_im_r;
        end
        GAIN_STEP_LIMIT_IM: begin
          operand_a_r <= scaled_r.re;
          operand_b_r <= scaled_r.re;
        end
        GAIN_STEP_SQUARE_RE: begin
          operand_a_r <= scaled_r.im;
          operand_b_r <= scaled_r.im;
        end
        GAIN_STEP_HOLD_OPERANDS: begin
          operand_a_r <= $signed(mantissa_r);
          operand_b_r <= $signed(ratio_r);
        end
        default: begin
          operand_a_r <= operand_a_r;
          operand_b_r <= operand_b_r;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      product_r <= '0;
    end else begin
      product_r <= operand_a_r * operand_b_r;
    end
  end

  // The target counts in steps of 8 LSB, six octaves of power added after
  // the logarithm. The register field is static, so its logarithm is formed
  // here in three stages and not in the block loop.
  always_ff @(posedge i_clk) begin
    target_square_r <= i_target * i_target;
    target_log_r    <= log2_approx({8'd0, target_square_r});
    log_target_r    <= target_log_r + LOG_W'(TARGET_OCTAVES << GAIN_FRAC_W);
  end

  // Hold band limits and the target level in 1/4096 dB
  always_ff @(posedge i_clk) begin
    inner_limit_r <= DB_W'(i_band) <<< DB_PER_BAND_LOG2;
    outer_limit_r <= (DB_W'(i_band) + DB_W'(i_hyst)) <<< DB_PER_BAND_LOG2;
    target_msb_r <= leading_one({8'd0, target_square_r});
    target_mantissa_r <= mantissa_bits(
        {8'd0, target_square_r}, leading_one({8'd0, target_square_r})
    );
    target_octaves_r <= $signed({15'd0, target_msb_r}) * DB_W'(DB_OCTAVE);
    target_fraction_r <= DB_W'(AGC_LOG[target_mantissa_r]) + DB_W'(DB_TARGET_OFFSET);
    target_db_r <= target_octaves_r + target_fraction_r;
  end

  assign outside_inner = hold_error_r > inner_limit_r || hold_error_r < -inner_limit_r;
  assign outside_outer = hold_error_r > outer_limit_r || hold_error_r < -outer_limit_r;
  assign hold_move = !pending_r && !i_tuner_busy
      && (follow_r || (holding_r ? outside_outer : outside_inner));

  // ---------------------------------------------------------------------------
  // FFT window position
  // ---------------------------------------------------------------------------
  // Output samples since the first sample of the last FFT window, held at
  // all ones while no window runs. A new gain is applied only in the guard
  // just after a window, before the next window can start even after a move
  // of half the shortest guard, because a step inside a window spreads into
  // every carrier.
  assign useful = (i_mode == MODE_8K) ? WINDOW_COUNT_W'(NU_8K) : WINDOW_COUNT_W'(NU_2K);
  assign gap = (window_count_r >= useful + WINDOW_COUNT_W'(GAP_FIRST)
      && window_count_r < useful + (useful >> 6) - WINDOW_COUNT_W'(GAP_MARGIN))
      || window_count_r == '1;
  assign spaced = windows_since_r >= 4'(STEP_SPACING);
  assign apply = step_r == GAIN_STEP_IDLE && !i_valid && pending_r && gap
      && (!hold_pending_r || spaced);
  assign o_tuner_allow = spaced && !pending_r;

  // A tuner word change after fill is described at its nominal size, which
  // the step table holds for up to 6 dB
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tuner_step_r          <= 1'b0;
      tuner_index_r         <= INDEX_W'(HOLD_STEPS);
      tuner_inverse_index_r <= INDEX_W'(HOLD_STEPS);
    end else begin
      tuner_step_r <= i_tuner_step;
      if (i_tuner_step) begin
        if (i_tuner_delta > $signed((AGC_GAIN_W + 1)'(HOLD_STEPS))) begin
          tuner_index_r         <= INDEX_W'(2 * HOLD_STEPS);
          tuner_inverse_index_r <= '0;
        end else if (i_tuner_delta < -$signed((AGC_GAIN_W + 1)'(HOLD_STEPS))) begin
          tuner_index_r         <= '0;
          tuner_inverse_index_r <= INDEX_W'(2 * HOLD_STEPS);
        end else begin
          tuner_index_r         <= INDEX_W'(HOLD_STEPS) + INDEX_W'(i_tuner_delta);
          tuner_inverse_index_r <= INDEX_W'(HOLD_STEPS) - INDEX_W'(i_tuner_delta);
        end
      end
    end
  end
  // Held steps keep STEP_SPACING windows apart, so that the channel estimator
  // never has two steps among the seven symbols it interpolates over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      windows_since_r <= 4'(STEP_SPACING);
    end else if ((apply && hold_pending_r) || i_tuner_step) begin
      windows_since_r <= '0;
    end else if (i_window_start && !spaced) begin
      windows_since_r <= windows_since_r + 4'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      window_count_r <= '1;
    end else if (i_window_start) begin
      window_count_r <= '0;
    end else if (o_valid && window_count_r != '1) begin
      window_count_r <= window_count_r + WINDOW_COUNT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Sample sequence and block loop
  // ---------------------------------------------------------------------------
  // Blocks after the first four are 16 times longer, so that the measured
  // power stays inside the dead band and the gain does not step during a symbol
  assign block_last = (fast_count_r != '0) ? block_count_r[FAST_BLOCK_LOG2-1:0] == '1
      : block_count_r == '1;
  assign power_share = (fast_count_r != '0) ? power_r >> FAST_BLOCK_LOG2
      : power_r >> SLOW_BLOCK_LOG2;

  assign gain_step = (fast_count_r != '0) ? error_r >>> FAST_SHIFT : error_r >>> SLOW_SHIFT;
  assign gain_nxt = (LOG_W + 2)'(gain_log_r) - (LOG_W + 2)'(gain_step);

  // Held step datapath
  always_ff @(posedge i_clk) begin
    unique case (step_r)
      GAIN_STEP_HOLD_DECIDE: begin
        level_rounded_r <= LEVEL_ROUND_W'((DB_W'(2 ** (DB_PER_LEVEL_LOG2 - 1)) - hold_error_r)
                >>> DB_PER_LEVEL_LOG2);
      end
      GAIN_STEP_HOLD_INDEX: begin
        ratio_index_r   <= INDEX_W'(HOLD_STEPS) + INDEX_W'(level_r);
        inverse_index_r <= INDEX_W'(HOLD_STEPS) - INDEX_W'(level_r);
        log_delta_r     <= (LEVEL_W + 15)'(level_r) * (LEVEL_W + 15)'(LOG_STEP_SCALE);
      end
      GAIN_STEP_HOLD_SCALE: begin
        held_mantissa_r <= (MANT_W + 1)'((product_r
                + PRODUCT_W'(2 ** (GAIN_RATIO_FRAC_W - 1))) >>> GAIN_RATIO_FRAC_W);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      step_r         <= GAIN_STEP_IDLE;
      sample_im_r    <= '0;
      scaled_r       <= '0;
      shifted_re_r   <= '0;
      shifted_im_r   <= '0;
      power_r        <= '0;
      block_power_r  <= '0;
      block_count_r  <= '0;
      fast_count_r   <= 3'(FAST_BLOCKS);
      log_measured_r <= '0;
      error_r        <= '0;
      gain_log_r     <= '0;
      gain_sum_r     <= '0;
      gain_move_r    <= 1'b0;
      mantissa_r     <= MANT_W'(2 ** (MANT_W - 2));
      shift_r        <= 5'd14;
      new_mantissa_r <= MANT_W'(2 ** (MANT_W - 2));
      new_shift_r    <= 5'd14;
      pending_r      <= 1'b0;
      o_valid        <= 1'b0;
      o_data         <= '0;

      // Held steps
      holding_r      <= 1'b0;
      follow_wait_r  <= 1'b0;
      follow_r       <= 1'b0;
      db_msb_r       <= '0;
      db_mantissa_r  <= '0;
      db_octaves_r   <= '0;
      db_fraction_r  <= '0;
      db_sum_r       <= '0;
      hold_error_r   <= '0;
      level_r        <= '0;
      ratio_r        <= GAIN_RATIO_W'(2 ** GAIN_RATIO_FRAC_W);
      inverse_r      <= GAIN_RATIO_W'(2 ** GAIN_RATIO_FRAC_W);
      hold_pending_r <= 1'b0;
      o_step         <= 1'b0;
      o_bb_step      <= 1'b0;
      o_ratio        <= GAIN_RATIO_W'(2 ** GAIN_RATIO_FRAC_W);
      o_inverse      <= GAIN_RATIO_W'(2 ** GAIN_RATIO_FRAC_W);
    end else begin
      o_valid   <= 1'b0;
      o_step    <= tuner_step_r;
      o_bb_step <= 1'b0;
      if (tuner_step_r) begin
        o_ratio   <= GAIN_RATIO_W'(HOLD_RATIO[tuner_index_r]);
        o_inverse <= GAIN_RATIO_W'(HOLD_RATIO[tuner_inverse_index_r]);
      end
      unique case (step_r)
        GAIN_STEP_IDLE: begin
          if (i_valid) begin
            sample_im_r <= i_data.im;
            step_r <= GAIN_STEP_SCALE_RE;
          end

          // The block restarts with the new gain, so that samples taken at
          // the old one do not move the gain a second time
          if (apply) begin
            mantissa_r     <= new_mantissa_r;
            shift_r        <= new_shift_r;
            pending_r      <= 1'b0;
            hold_pending_r <= 1'b0;
            block_count_r  <= '0;
            o_step         <= hold_pending_r;
            o_bb_step      <= hold_pending_r;
            o_ratio        <= ratio_r;
            o_inverse      <= inverse_r;
          end
        end
        GAIN_STEP_SCALE_RE: step_r <= GAIN_STEP_SCALE_IM;
        GAIN_STEP_SCALE_IM: begin
          shifted_re_r <= product_r >>> (shift_r - 5'd1);
          step_r       <= GAIN_STEP_ROUND_RE;
        end
        GAIN_STEP_ROUND_RE: begin
          shifted_im_r <= product_r >>> (shift_r - 5'd1);
          shifted_re_r <= (shifted_re_r + PRODUCT_W'(1)) >>> 1;
          step_r       <= GAIN_STEP_ROUND_IM;
        end
        GAIN_STEP_ROUND_IM: begin
          shifted_im_r <= (shifted_im_r + PRODUCT_W'(1)) >>> 1;
          scaled_r.re  <= saturate(shifted_re_r, OUT_MAX);
          step_r       <= GAIN_STEP_LIMIT_IM;
        end
        GAIN_STEP_LIMIT_IM: begin
          scaled_r.im <= saturate(shifted_im_r, OUT_MAX);
          step_r      <= GAIN_STEP_SQUARE_RE;
        end
        GAIN_STEP_SQUARE_RE: begin
          o_valid <= 1'b1;
          o_data  <= scaled_r;
          step_r  <= GAIN_STEP_SQUARE_IM;
        end
        GAIN_STEP_SQUARE_IM: begin
          power_r <= 32'(product_r);
          step_r  <= GAIN_STEP_POWER_RE;
        end
        GAIN_STEP_POWER_RE: begin
          power_r <= power_r + 32'(product_r);
          step_r  <= GAIN_STEP_POWER_IM;
        end
        GAIN_STEP_POWER_IM: step_r <= GAIN_STEP_ACCUMULATE;
        GAIN_STEP_ACCUMULATE: begin
          block_power_r <= ((block_count_r == '0) ? '0 : block_power_r) + power_share;
          block_count_r <= block_last ? '0 : block_count_r + SLOW_BLOCK_LOG2'(1);
          step_r        <= block_last ? GAIN_STEP_LOG : GAIN_STEP_IDLE;
        end
        GAIN_STEP_LOG: begin
          log_measured_r <= log2_approx(block_power_r);
          db_msb_r       <= leading_one(block_power_r);
          db_mantissa_r  <= mantissa_bits(block_power_r, leading_one(block_power_r));
          step_r         <= GAIN_STEP_ERROR;
        end
        GAIN_STEP_ERROR: begin
          error_r       <= $signed({1'b0, log_measured_r}) - $signed({1'b0, log_target_r});
          db_octaves_r  <= $signed({15'd0, db_msb_r}) * DB_W'(DB_OCTAVE);
          db_fraction_r <= DB_W'(AGC_LOG[db_mantissa_r]);
          step_r        <= GAIN_STEP_UPDATE;
        end
        GAIN_STEP_UPDATE: begin
          // Hold inside the dead band once settled, so the FFT block exponent
          // does not toggle between symbols
          gain_sum_r <= gain_nxt;
          gain_move_r <= fast_count_r != '0 || error_r > (LOG_W + 1)'(DEADBAND)
              || error_r < -(LOG_W + 1)'(DEADBAND);
          if (fast_count_r != '0) begin
            fast_count_r <= fast_count_r - 3'd1;
          end
          step_r <= i_hold ? GAIN_STEP_HOLD_SUM : GAIN_STEP_LIMIT;
        end
        GAIN_STEP_LIMIT: begin
          if (gain_move_r) begin
            if (gain_sum_r > (LOG_W + 2)'(GAIN_MAX)) begin
              gain_log_r <= GAIN_W'(GAIN_MAX);
            end else if (gain_sum_r < (LOG_W + 2)'(GAIN_MIN)) begin
              gain_log_r <= GAIN_W'(GAIN_MIN);
            end else begin
              gain_log_r <= GAIN_W'(gain_sum_r);
            end
          end
          step_r <= GAIN_STEP_EXPAND;
        end
        GAIN_STEP_EXPAND: begin
          // 2^f is taken as 1 + f, which the loop absorbs
          new_mantissa_r <= {2'b01, gain_log_r[GAIN_FRAC_W-1:0], 2'b00};
          new_shift_r    <= 5'(14 - $signed(gain_log_r[GAIN_W-1:GAIN_FRAC_W]));
          pending_r      <= pending_r || gain_move_r;
          step_r         <= GAIN_STEP_IDLE;
        end

        // Held step of n/16 dB, n the level error rounded and limited
        GAIN_STEP_HOLD_SUM: begin
          db_sum_r <= db_octaves_r + db_fraction_r;
          step_r   <= GAIN_STEP_HOLD_SIZE;
        end
        GAIN_STEP_HOLD_SIZE: begin
          hold_error_r <= db_sum_r - target_db_r;
          step_r       <= GAIN_STEP_HOLD_DECIDE;
        end
        GAIN_STEP_HOLD_DECIDE: begin
          holding_r <= !hold_move && (holding_r || !outside_inner);
          follow_r <= 1'b0;
          step_r <= hold_move ? GAIN_STEP_HOLD_LIMIT : GAIN_STEP_IDLE;
        end
        GAIN_STEP_HOLD_LIMIT: begin
          if (level_rounded_r > $signed(LEVEL_ROUND_W'(HOLD_STEPS))) begin
            level_r <= LEVEL_W'(HOLD_STEPS);
          end else if (level_rounded_r < -$signed(LEVEL_ROUND_W'(HOLD_STEPS))) begin
            level_r <= -LEVEL_W'(HOLD_STEPS);
          end else begin
            level_r <= LEVEL_W'(level_rounded_r);
          end
          step_r <= GAIN_STEP_HOLD_INDEX;
        end
        GAIN_STEP_HOLD_INDEX: begin
          step_r <= GAIN_STEP_HOLD_TABLE;
        end
        GAIN_STEP_HOLD_TABLE: begin
          ratio_r   <= GAIN_RATIO_W'(HOLD_RATIO[ratio_index_r]);
          inverse_r <= GAIN_RATIO_W'(HOLD_RATIO[inverse_index_r]);
          step_r    <= GAIN_STEP_HOLD_OPERANDS;
        end
        GAIN_STEP_HOLD_OPERANDS: step_r <= GAIN_STEP_HOLD_MULTIPLY;
        GAIN_STEP_HOLD_MULTIPLY: step_r <= GAIN_STEP_HOLD_SCALE;
        GAIN_STEP_HOLD_SCALE: begin
          gain_log_r <= gain_log_r + GAIN_W'(log_delta_r >>> 8);
          step_r <= GAIN_STEP_HOLD_NORM;
        end
        GAIN_STEP_HOLD_NORM: begin
          // The mantissa stays in [2^14, 2^15), so it is positive on the
          // signed multiplier port
          if (held_mantissa_r >= (MANT_W + 1)'(2 * MANT_NORM)) begin
            new_mantissa_r <= (held_mantissa_r >= (MANT_W + 1)'(4 * MANT_NORM - 1)) ?
                MANT_W'(2 * MANT_NORM - 1) : MANT_W'((held_mantissa_r + 1'b1) >> 1);
            new_shift_r <= shift_r - 5'd1;
          end else if (held_mantissa_r < (MANT_W + 1)'(MANT_NORM)) begin
            new_mantissa_r <= MANT_W'(held_mantissa_r << 1);
            new_shift_r    <= shift_r + 5'd1;
          end else begin
            new_mantissa_r <= MANT_W'(held_mantissa_r);
            new_shift_r    <= shift_r;
          end
          pending_r      <= 1'b1;
          hold_pending_r <= 1'b1;
          step_r         <= GAIN_STEP_IDLE;
        end
        default:                 step_r <= GAIN_STEP_IDLE;
      endcase

      // A tuner step restarts the block at the next window as one short
      // block, whose error is then taken out whatever the band
      if (!i_hold) begin
        holding_r     <= 1'b0;
        follow_wait_r <= 1'b0;
        follow_r      <= 1'b0;
      end else if (i_tuner_step) begin
        follow_wait_r <= 1'b1;
      end else if (i_window_start && follow_wait_r) begin
        follow_wait_r <= 1'b0;
        follow_r      <= 1'b1;
        fast_count_r  <= 3'd1;
        block_count_r <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_input_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> step_r == GAIN_STEP_IDLE)
  else $error("cdm_fe_gain: input arrived during the sample sequence");

  // A flush returns the gain to unity wherever it falls and abandons the
  // window, so only a change outside reset and flush must come from a step
  property p_gain_outside_window;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) ($changed(
        mantissa_r
    ) || $changed(
        shift_r
    )) && $past(
        i_rst_n
    ) && !$past(
        i_flush
    ) |-> $past(
        apply
    );
  endproperty
  // The level is limited to +-HOLD_STEPS, so both reads stay inside the table
  a_table_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      step_r == GAIN_STEP_HOLD_TABLE |-> ratio_index_r <= INDEX_W'(2 * HOLD_STEPS)
      && inverse_index_r <= INDEX_W'(2 * HOLD_STEPS))
  else $error("cdm_fe_gain: held step outside the ratio table");

  a_gain_outside_window :
  assert property (p_gain_outside_window)
  else $error("cdm_fe_gain: gain changed inside an FFT window");
`endif

endmodule
