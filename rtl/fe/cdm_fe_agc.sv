// =============================================================================
// cdm_fe_agc.sv : tuner AGC loop and ADC statistics
// =============================================================================

module cdm_fe_agc
  import cdm_pkg::*;
  import cdm_fe_coef_pkg::*;
#(
    parameter logic [AGC_GAIN_W-1:0] GAIN_RESET = 12'h800
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_restart,
    input  logic                         i_valid,
    input  logic signed [     ADC_W-1:0] i_data,
    input  logic        [          11:0] i_target,
    input  logic        [           3:0] i_window_log2,
    input  logic        [           3:0] i_gain_shift,
    input  logic        [           7:0] i_lock_band,
    input  logic        [AGC_GAIN_W-1:0] i_gain_init,
    input  logic                         i_hold,
    input  logic                         i_bb_valid,
    input  logic                         i_window_start,
    input  mode_e                        i_mode,
    input  logic                         i_gain_hold,
    input  logic        [           7:0] i_tuner_band,
    input  logic                         i_tuner_allow,
    output logic        [AGC_GAIN_W-1:0] o_gain,
    output logic                         o_update,
    output logic                         o_tuner_step,
    output logic signed [  AGC_GAIN_W:0] o_tuner_delta,
    output logic                         o_tuner_busy,
    output fe_status_t                   o_status
);

  localparam int unsigned SQUARE_W = 2 * ADC_W - 1;
  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = 16;
  localparam int unsigned TOTAL_W = LOW_W + HIGH_W;
  localparam int unsigned MSB_W = $clog2(TOTAL_W);
  localparam int unsigned MANT_W = $clog2(LOG_ENTRIES);
  localparam int unsigned POWER_W = 12;
  localparam int unsigned QUARTER_W = 24;
  // one octave in 1/4096 dB
  localparam int unsigned OCTAVE = 12330;
  localparam int unsigned FULL_SCALE_LOG2 = 2 * (ADC_W - 1);
  localparam int unsigned GAIN_FRAC_W = 16;
  localparam int unsigned ACC_W = AGC_GAIN_W + GAIN_FRAC_W + 1;
  localparam int unsigned LOCK_WINDOWS = 4;
  localparam int unsigned SPAN_LOG2 = 4;
  localparam int unsigned LATE_FIRST = 8;
  // A word after fill moves by at most 6 dB, the range of the step table
  localparam int signed LATE_LIMIT = 96 * 8;
  localparam int unsigned ERROR_W = POWER_W + 2;
  localparam int unsigned SPAN_W = ERROR_W + SPAN_LOG2;
  // A full integrator plus the largest error at loop gain 2^0 must not wrap
  // before the clamp, so the sum is one bit wider than the shifted error
  localparam int unsigned SUM_W = ERROR_W + GAIN_FRAC_W + 1;
  localparam int signed ADC_MAX = 2 ** (ADC_W - 1) - 1;
  localparam int signed ADC_MIN = -(2 ** (ADC_W - 1));
  localparam int unsigned WINDOW_COUNT_W = FFT_ADDR_W + 1;
  // ADC to output delay in output samples, and room for the filter spread
  localparam int unsigned TUNER_LEAD = 19;
  localparam int unsigned TUNER_SPREAD = 8;

  logic        [       COUNT_W-1:0] clip_count_r;
  logic        [      SQUARE_W-1:0] square_r;
  logic                             square_valid_r;
  logic        [              15:0] sample_count_r;
  logic                             window_end;
  logic                             square_first_r;
  logic                             square_last_r;
  logic        [         LOW_W-1:0] low_r;
  logic                             carry_r;
  logic                             clear_high_r;
  logic        [        HIGH_W-1:0] high_r;
  logic        [               1:0] end_delay_r;
  logic        [       TOTAL_W-1:0] total_r;
  logic                             total_valid_r;
  logic        [         MSB_W-1:0] msb_r;
  logic        [        MANT_W-1:0] mantissa_r;
  logic                             zero_r;
  logic                             log_valid_r;
  logic signed [               6:0] octaves_r;
  logic signed [              15:0] fraction_r;
  logic                             zero_2_r;
  logic                             octave_valid_r;
  logic signed [     QUARTER_W-1:0] scaled_r;
  logic signed [              15:0] fraction_2_r;
  logic                             zero_3_r;
  logic                             scaled_valid_r;
  logic signed [     QUARTER_W-1:0] power_fine_r;
  logic                             zero_4_r;
  logic                             fine_valid_r;
  logic signed [     QUARTER_W-1:0] rounded_r;
  logic                             zero_5_r;
  logic                             rounded_valid_r;
  logic        [       POWER_W-1:0] adc_power_r;
  logic                             power_valid_r;
  logic signed [         POWER_W:0] raw_error_r;
  logic                             raw_valid_r;
  logic signed [      AGC_GAIN_W:0] waiting_step_r;
  logic signed [       ERROR_W-1:0] error_r;
  logic                             error_valid_r;
  logic signed [         ACC_W-1:0] gain_acc_r;
  logic signed [         SUM_W-1:0] gain_sum_r;
  logic                             gain_load_r;
  logic        [       ERROR_W-2:0] magnitude_r;
  logic                             magnitude_valid_r;
  logic        [               2:0] band_count_r;
  logic                             lock_r;
  logic signed [         ACC_W-1:0] init_acc;
  logic                             dead_band;
  logic signed [        SPAN_W-1:0] span_sum_r;
  logic signed [        SPAN_W-1:0] late_sum_r;
  logic signed [        SPAN_W-1:0] late_limited;
  logic                             outside_r;
  logic        [     SPAN_LOG2-1:0] span_count_r;
  logic                             span_end_r;
  logic                             span_check_r;
  logic        [        SPAN_W-1:0] span_magnitude_r;
  logic signed [         ACC_W-1:0] span_step_r;
  logic                             span_move_r;
  logic signed [           ACC_W:0] span_gain_sum_r;
  logic        [        SPAN_W-1:0] span_limit;
  logic        [         MSB_W-1:0] msb_nxt;
  logic        [WINDOW_COUNT_W-1:0] window_count_r;
  logic        [WINDOW_COUNT_W-1:0] useful;
  logic        [WINDOW_COUNT_W-1:0] gap_first;
  logic        [WINDOW_COUNT_W-1:0] gap_last;
  logic                             tuner_gap;
  logic                             restart_r;
  logic                             gain_hold_r;
  logic                             hold_rise;
  logic        [    AGC_GAIN_W-1:0] gain_word;
  logic                             word_waiting;
  logic                             give_word;
  // verilator lint_off UNUSEDSIGNAL
  // The leading one and the bits below the mantissa fall away
  logic        [       TOTAL_W-1:0] normal_nxt;
  // verilator lint_on UNUSEDSIGNAL

  // A shorter window written mid-window ends the present one at once
  assign window_end = (sample_count_r >= 16'((32'd1 << i_window_log2) - 1));

  // ---------------------------------------------------------------------------
  // Clip count and square
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      clip_count_r   <= '0;
      square_r       <= '0;
      square_valid_r <= 1'b0;
      square_first_r <= 1'b0;
      square_last_r  <= 1'b0;
      sample_count_r <= '0;
    end else begin
      square_valid_r <= i_valid;
      if (i_valid) begin
        if ((i_data == ADC_W'(ADC_MAX) || i_data == ADC_W'(ADC_MIN)) && clip_count_r != '1) begin
          clip_count_r <= clip_count_r + COUNT_W'(1);
        end
        square_r <= SQUARE_W'(i_data * i_data);
        square_first_r <= (sample_count_r == '0);
        square_last_r <= window_end;
        sample_count_r <= window_end ? '0 : sample_count_r + 16'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sum, split with a registered carry
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      low_r         <= '0;
      carry_r       <= 1'b0;
      clear_high_r  <= 1'b0;
      high_r        <= '0;
      end_delay_r   <= '0;
      total_r       <= '0;
      total_valid_r <= 1'b0;
    end else begin
      carry_r      <= 1'b0;
      clear_high_r <= square_valid_r && square_first_r;
      if (square_valid_r) begin
        {carry_r, low_r} <= (square_first_r ? (LOW_W + 1)'(0) : (LOW_W + 1)'(low_r)) + (LOW_W + 1)'(square_r);
      end
      high_r        <= (clear_high_r ? '0 : high_r) + HIGH_W'(carry_r);
      end_delay_r   <= {end_delay_r[0], square_valid_r && square_last_r};
      total_valid_r <= end_delay_r[1];
      if (end_delay_r[1]) begin
        total_r <= {high_r, low_r};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Power in 1/16 dB below full scale
  // ---------------------------------------------------------------------------
  // Full scale is a square of 2^22, a DC word of -2048.
  always_comb begin
    msb_nxt = '0;
    for (int i = 0; i < TOTAL_W; i++) begin
      if (total_r[i]) begin
        msb_nxt = MSB_W'(i);
      end
    end
  end

  assign normal_nxt = total_r << (MSB_W'(TOTAL_W - 1) - msb_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      msb_r           <= '0;
      mantissa_r      <= '0;
      zero_r          <= 1'b0;
      log_valid_r     <= 1'b0;
      octaves_r       <= '0;
      fraction_r      <= '0;
      zero_2_r        <= 1'b0;
      octave_valid_r  <= 1'b0;
      scaled_r        <= '0;
      fraction_2_r    <= '0;
      zero_3_r        <= 1'b0;
      scaled_valid_r  <= 1'b0;
      power_fine_r    <= '0;
      zero_4_r        <= 1'b0;
      fine_valid_r    <= 1'b0;
      rounded_r       <= '0;
      zero_5_r        <= 1'b0;
      rounded_valid_r <= 1'b0;
      adc_power_r     <= '0;
      power_valid_r   <= 1'b0;
    end else begin
      log_valid_r <= total_valid_r;
      if (total_valid_r) begin
        msb_r      <= msb_nxt;
        mantissa_r <= normal_nxt[TOTAL_W-2-:MANT_W];
        zero_r     <= (total_r == '0);
      end

      octave_valid_r <= log_valid_r;
      if (log_valid_r) begin
        octaves_r  <= 7'(FULL_SCALE_LOG2) + 7'(i_window_log2) - 7'(msb_r);
        fraction_r <= AGC_LOG[mantissa_r];
        zero_2_r   <= zero_r;
      end

      scaled_valid_r <= octave_valid_r;
      if (octave_valid_r) begin
        scaled_r     <= octaves_r * $signed(QUARTER_W'(OCTAVE));
        fraction_2_r <= fraction_r;
        zero_3_r     <= zero_2_r;
      end

      fine_valid_r <= scaled_valid_r;
      if (scaled_valid_r) begin
        power_fine_r <= scaled_r - QUARTER_W'(fraction_2_r);
        zero_4_r     <= zero_3_r;
      end

      rounded_valid_r <= fine_valid_r;
      if (fine_valid_r) begin
        rounded_r <= (power_fine_r + QUARTER_W'(128)) >>> 8;
        zero_5_r  <= zero_4_r;
      end

      power_valid_r <= rounded_valid_r;
      if (rounded_valid_r) begin
        if (zero_5_r || rounded_r > QUARTER_W'(2 ** POWER_W - 1)) begin
          adc_power_r <= '1;
        end else if (rounded_r < 0) begin
          adc_power_r <= '0;
        end else begin
          adc_power_r <= POWER_W'(rounded_r);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain loop and lock
  // ---------------------------------------------------------------------------
  // A positive error means the signal sits below target, so gain rises. The
  // sum and its clamp take one clock each. A window that ends while a word
  // waits for the guard was measured at the old word, so the waiting step is
  // taken off its error as the level at the new word would show it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      raw_error_r       <= '0;
      raw_valid_r       <= 1'b0;
      waiting_step_r    <= '0;
      error_r           <= '0;
      error_valid_r     <= 1'b0;
      gain_sum_r        <= '0;
      gain_load_r       <= 1'b0;
      magnitude_r       <= '0;
      magnitude_valid_r <= 1'b0;
      band_count_r      <= '0;
      lock_r            <= 1'b0;
    end else begin
      raw_valid_r <= power_valid_r;
      if (power_valid_r) begin
        raw_error_r <= $signed({1'b0, adc_power_r}) - $signed({1'b0, i_target});
      end

      waiting_step_r <= $signed({1'b0, gain_word}) - $signed({1'b0, o_gain});
      error_valid_r  <= raw_valid_r;
      if (raw_valid_r) begin
        error_r <= ERROR_W'(raw_error_r) - ERROR_W'(waiting_step_r);
      end

      gain_load_r       <= error_valid_r && !i_hold;
      magnitude_valid_r <= error_valid_r;
      if (error_valid_r) begin
        gain_sum_r  <= SUM_W'(gain_acc_r) + ((SUM_W'(error_r) <<< GAIN_FRAC_W) >>> i_gain_shift);
        magnitude_r <= error_r[ERROR_W-1] ? (ERROR_W - 1)'(-error_r) : (ERROR_W - 1)'(error_r);
      end

      if (magnitude_valid_r) begin
        if (magnitude_r <= (ERROR_W - 1)'(i_lock_band)) begin
          if (band_count_r != 3'(LOCK_WINDOWS)) begin
            band_count_r <= band_count_r + 3'd1;
          end
        end else begin
          band_count_r <= '0;
        end
      end
      lock_r <= (band_count_r == 3'(LOCK_WINDOWS));
    end
  end

  assign init_acc = ACC_W'({i_gain_init, GAIN_FRAC_W'(0)});

  // ---------------------------------------------------------------------------
  // Locked span
  // ---------------------------------------------------------------------------
  // Once locked, the window errors are summed over spans of 16 windows. When
  // the mean error of a span lies outside half the lock band, the word moves
  // once by that mean, whatever the loop gain. The mean of 16 windows is about
  // four times steadier than one window. After fill the spans run whether or
  // not lock is set, the limit is the tuner band in 1/64 dB, and the word
  // moves by the mean of the last 8 windows. A level step in the first half of
  // a span is then taken in full, and one in the second half waits for the
  // next span.
  assign span_limit = i_gain_hold ? SPAN_W'(i_tuner_band) << (SPAN_LOG2 - 2)
      : SPAN_W'(i_lock_band >> 1) << SPAN_LOG2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      span_sum_r       <= '0;
      late_sum_r       <= '0;
      span_count_r     <= '0;
      span_end_r       <= 1'b0;
      span_check_r     <= 1'b0;
      span_magnitude_r <= '0;
      span_step_r      <= '0;
      span_move_r      <= 1'b0;
      span_gain_sum_r  <= '0;
    end else begin
      span_end_r <= error_valid_r && (lock_r || i_gain_hold) && span_count_r == '1;
      if (error_valid_r) begin
        if (lock_r || i_gain_hold) begin
          span_sum_r <= ((span_count_r == '0) ? '0 : span_sum_r) + SPAN_W'(error_r);
          late_sum_r   <= ((span_count_r == SPAN_LOG2'(LATE_FIRST)) ? '0 : late_sum_r)
              + SPAN_W'(error_r);
          span_count_r <= span_count_r + SPAN_LOG2'(1);
        end else begin
          span_count_r <= '0;
        end
      end

      // The last window must itself lie inside the band, or lock falls
      span_check_r <= span_end_r && (i_gain_hold || magnitude_r <= (ERROR_W - 1)'(i_lock_band));
      span_magnitude_r <= span_sum_r[SPAN_W-1] ? -span_sum_r : span_sum_r;
      span_step_r      <= i_gain_hold ? ACC_W'(late_limited) <<< (GAIN_FRAC_W - SPAN_LOG2 + 1)
          : ACC_W'(span_sum_r) <<< (GAIN_FRAC_W - SPAN_LOG2);

      span_move_r <= span_check_r && span_magnitude_r > span_limit;
      span_gain_sum_r <= (ACC_W + 1)'(gain_acc_r) + (ACC_W + 1)'(span_step_r);
    end
  end

  assign late_limited = (late_sum_r > SPAN_W'(LATE_LIMIT)) ? SPAN_W'(LATE_LIMIT)
      : (late_sum_r < -SPAN_W'(LATE_LIMIT)) ? -SPAN_W'(LATE_LIMIT) : late_sum_r;

  // A window beyond the tuner band after fill marks the level as the tuner's
  // to correct, so that the in-band gain does not step on it meanwhile
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      outside_r <= 1'b0;
    end else if (!i_gain_hold) begin
      outside_r <= 1'b0;
    end else if (magnitude_valid_r) begin
      outside_r <= magnitude_r > (ERROR_W - 1)'(i_tuner_band >> 2);
    end
  end

  assign o_tuner_busy = i_gain_hold && (outside_r || word_waiting);

  // Once locked, an error inside the lock band is not integrated window by
  // window. The power of an OFDM window wanders by a few tenths of a dB, and
  // every step of the tuner word inside an FFT window spreads into all
  // carriers.
  assign dead_band = i_gain_hold || (lock_r && (magnitude_r <= (ERROR_W - 1)'(i_lock_band)));

  // The integrator drops a word still waiting from the loop when the hold
  // rises, because a word given after fill counts as a tuner step and its
  // symbol is erased. The in-band gain takes that level change instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_hold_r <= 1'b0;
    end else begin
      gain_hold_r <= i_gain_hold;
    end
  end

  assign hold_rise = i_gain_hold && !gain_hold_r;

  // A flush alone keeps the integrator, so that the tuner stays where it is
  // while the datapath restarts. Only a restart returns it to the initial gain.
  // Under the gain hold a span that ends while a word waits is dropped, so
  // that one word never carries more than the 6 dB that its ratio can describe.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_acc_r <= ACC_W'({GAIN_RESET, GAIN_FRAC_W'(0)});
    end else if (i_restart) begin
      gain_acc_r <= init_acc;
    end else if (hold_rise && !i_hold) begin
      gain_acc_r <= ACC_W'({o_gain, GAIN_FRAC_W'(0)});
    end else if (gain_load_r && !i_flush && !dead_band) begin
      if (gain_sum_r < 0) begin
        gain_acc_r <= '0;
      end else if (gain_sum_r > SUM_W'({AGC_GAIN_W'('1), GAIN_FRAC_W'('1)})) begin
        gain_acc_r <= ACC_W'({AGC_GAIN_W'('1), GAIN_FRAC_W'('1)});
      end else begin
        gain_acc_r <= ACC_W'(gain_sum_r);
      end
    end else if (span_move_r && !i_hold && !i_flush && !(i_gain_hold && word_waiting)) begin
      if (span_gain_sum_r < 0) begin
        gain_acc_r <= '0;
      end else if (span_gain_sum_r > (ACC_W + 1)'({AGC_GAIN_W'('1), GAIN_FRAC_W'('1)})) begin
        gain_acc_r <= ACC_W'({AGC_GAIN_W'('1), GAIN_FRAC_W'('1)});
      end else begin
        gain_acc_r <= ACC_W'(span_gain_sum_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FFT window position
  // ---------------------------------------------------------------------------
  // Output samples since the first sample of the last FFT window, held at all
  // ones while no window runs. A tuner step reaches the output TUNER_LEAD
  // samples after it is given, so the word is given that much ahead of the
  // guard after the window, with TUNER_SPREAD samples kept clear on either
  // side. The gap ends as early as that of the in-band gain.
  assign useful = (i_mode == MODE_8K) ? WINDOW_COUNT_W'(NU_8K) : WINDOW_COUNT_W'(NU_2K);
  assign gap_first = useful + WINDOW_COUNT_W'(TUNER_SPREAD) - WINDOW_COUNT_W'(TUNER_LEAD);
  assign gap_last = useful + (useful >> 6) - WINDOW_COUNT_W'(TUNER_SPREAD + TUNER_LEAD);
  assign tuner_gap = (window_count_r >= gap_first && window_count_r <= gap_last)
      || window_count_r == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      window_count_r <= '1;
    end else if (i_window_start) begin
      window_count_r <= '0;
    end else if (i_bb_valid && window_count_r != '1) begin
      window_count_r <= window_count_r + WINDOW_COUNT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Tuner word
  // ---------------------------------------------------------------------------
  // A new word waits for the gap, and for the release of a hold. A restart
  // gives its word at once, under hold too.
  assign gain_word = AGC_GAIN_W'(gain_acc_r >>> GAIN_FRAC_W);
  assign word_waiting = (gain_word != o_gain);
  assign give_word    = restart_r
      || (tuner_gap && !i_hold && !hold_rise && (!i_gain_hold || i_tuner_allow));

  // Reset takes the register's reset value rather than i_gain_init, which is
  // itself only defined from the same edge on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gain        <= GAIN_RESET;
      o_update      <= 1'b0;
      o_tuner_step  <= 1'b0;
      o_tuner_delta <= '0;
      restart_r     <= 1'b0;
    end else begin
      restart_r     <= i_restart;
      o_update      <= give_word && word_waiting;
      o_tuner_step  <= give_word && word_waiting && i_gain_hold && !restart_r;
      o_tuner_delta <= $signed({1'b0, gain_word}) - $signed({1'b0, o_gain});
      if (give_word) begin
        o_gain <= gain_word;
      end
    end
  end

  assign o_status.agc_lock   = lock_r;
  assign o_status.agc_gain   = o_gain;
  assign o_status.clip_count = clip_count_r;
  assign o_status.adc_power  = adc_power_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_update_on_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      o_gain
  ) |-> o_update)
  else $error("cdm_fe_agc: gain changed without an update pulse");

  a_update_only_on_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_update |-> $changed(o_gain))
  else $error("cdm_fe_agc: update pulse without a gain change");

  a_hold_freezes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart) i_hold && $past(
      i_hold
  ) && $past(
      i_hold, 2
  ) && !$past(
      i_restart
  ) && !$past(
      i_restart, 2
  ) |-> !o_update)
  else $error("cdm_fe_agc: gain moved while held");

  a_flush_keeps_gain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && !i_restart |=> $stable(
      gain_acc_r
  ))
  else $error("cdm_fe_agc: integrator moved in a flush without a restart");

  a_update_in_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_update |-> $past(
      tuner_gap || restart_r
  ))
  else $error("cdm_fe_agc: tuner word changed inside an FFT window");

  a_hold_rise_drops_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_rise && !i_hold && !i_restart && !restart_r
      |=> gain_word == o_gain)
  else $error("cdm_fe_agc: a word from before the gain hold was kept");

  a_restart_loads_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |=> gain_acc_r == $past(
      init_acc
  ))
  else $error("cdm_fe_agc: restart did not load the initial gain");
`endif

endmodule
