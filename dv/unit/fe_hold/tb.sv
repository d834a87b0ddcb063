// =============================================================================
// tb.sv : in-band gain and tuner word held after fill
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 60_000_000;
  localparam int unsigned NU = NU_2K;
  localparam int unsigned PERIOD = NU + NU / 4;
  localparam int unsigned GAP_FIRST = NU + 1;
  localparam int unsigned GAP_END = NU + NU / 64 - 4;
  localparam int TUNER_GAP_FIRST = NU - 11;
  localparam int TUNER_GAP_LAST = NU + NU / 64 - 27;
  localparam int unsigned STEP_SPACING = 8;
  localparam real TARGET_RMS = 8.0 * 343.0;
  localparam int unsigned ADC_SLOT = 9;
  localparam int unsigned ADC_PER_BB = 4;
  localparam logic signed [AGC_GAIN_W:0] TUNER_DELTA = -13'sd32;
  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  int cycle = 0;
  int failures = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  // Unit normal value by the Box-Muller method
  function automatic real normal();
    real first;
    real second;
    first  = (real'($urandom) + 1.0) / 4294967297.0;
    second = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(first)) * $cos(2.0 * 3.14159265358979 * second);
  endfunction

  function automatic int table_ratio(input int level);
    return $rtoi(16384.0 * $pow(10.0, real'(level) / 320.0) + 0.5);
  endfunction

  // ===========================================================================
  // In-band gain
  // ===========================================================================
  logic                     gain_valid;
  cplx_t                    gain_in;
  logic                     gain_window;
  logic                     gain_hold;
  logic                     tuner_step;
  logic                     out_valid;
  cplx_t                    out_data;
  logic                     step;
  logic  [GAIN_RATIO_W-1:0] ratio;
  logic  [GAIN_RATIO_W-1:0] inverse;
  logic                     bb_step;
  int                       tuner_steps = 0;
  int                       tuner_window = -100;
  cdm_fe_gain u_gain (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (1'b0),
      .i_valid       (gain_valid),
      .i_data        (gain_in),
      .i_target      (12'd343),
      .i_mode        (MODE_2K),
      .i_window_start(gain_window),
      .i_hold        (gain_hold),
      .i_band        (8'h20),
      .i_hyst        (8'h08),
      .i_tuner_step  (tuner_step),
      .i_tuner_delta (TUNER_DELTA),
      .i_tuner_busy  (1'b0),
      .o_tuner_allow (),
      .o_bb_step     (bb_step),
      .o_valid       (out_valid),
      .o_data        (out_data),
      .o_step        (step),
      .o_ratio       (ratio),
      .o_inverse     (inverse)
  );

  // Output samples since the last window start, and the window count
  int   bb_index = 0;
  int   since_window = -1;
  int   windows = 0;
  int   steps = 0;
  int   last_step_window = -100;
  int   last_level = 0;
  real  gain_before;
  logic applied;

  function automatic real applied_gain();
    return real'(u_gain.mantissa_r) / real'(64'd1 << u_gain.shift_r);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (gain_window) begin
        since_window <= 0;
        windows <= windows + 1;
      end else if (out_valid && since_window >= 0) begin
        since_window <= since_window + 1;
      end
    end
  end

  // Every held step: table ratio and inverse, the gain it applies, the gap
  // and the spacing from the last step
  logic [15:0] mantissa_seen;
  logic [ 4:0] shift_seen;

  always @(posedge clk) begin
    mantissa_seen <= u_gain.mantissa_r;
    shift_seen    <= u_gain.shift_r;
    if (rst_n && gain_hold && (u_gain.mantissa_r != mantissa_seen ||
                               u_gain.shift_r != shift_seen)) begin
      if (!(since_window >= GAP_FIRST && since_window < GAP_END)) begin
        $error("held gain changed %0d samples after a window start", since_window);
        failures++;
      end
    end
  end

  always @(posedge clk) begin
    real found;
    int  level;  // A tuner change is described at its nominal size and moves no gain here
    if (rst_n && step && !bb_step) begin
      $display("tuner step: ratio %0d, inverse %0d, window %0d", ratio, inverse, windows);
      if (int'(ratio) != table_ratio(
              int'(TUNER_DELTA)
          ) || int'(inverse) != table_ratio(
              -int'(TUNER_DELTA)
          )) begin
        $error("tuner step described as %0d and %0d", ratio, inverse);
        failures++;
      end
      tuner_steps  <= tuner_steps + 1;
      tuner_window <= windows;
    end
    if (rst_n && bb_step) begin
      if (windows - tuner_window < STEP_SPACING) begin
        $error("held step %0d windows after a tuner step", windows - tuner_window);
        failures++;
      end
      level = 999;
      for (int n = -96; n <= 96; n++) begin
        if (table_ratio(n) == int'(ratio)) level = n;
      end
      found = applied_gain() / gain_before;
      $display("step %0d: level %0d/16 dB, ratio %0d, inverse %0d, applied %.6f, window %0d",
               steps, level, ratio, inverse, found, windows);
      if (level == 999 || int'(inverse) != table_ratio(-level)) begin
        $error("ratio %0d and inverse %0d are no table pair", ratio, inverse);
        failures++;
      end else if (found / (real'(ratio) / 16384.0) > 1.0 + 1.0 / 8192.0 ||
                   found / (real'(ratio) / 16384.0) < 1.0 - 1.0 / 8192.0) begin
        $error("applied gain ratio %.6f against %.6f", found, real'(ratio) / 16384.0);
        failures++;
      end
      if (windows - last_step_window < STEP_SPACING) begin
        $error("steps %0d windows apart", windows - last_step_window);
        failures++;
      end
      last_step_window <= windows;
      last_level <= level;
      steps <= steps + 1;
    end
    if (rst_n && !gain_hold) begin
      gain_before <= applied_gain();
    end else if (rst_n && bb_step) begin
      gain_before <= applied_gain();
    end
  end

  // Complex samples of RMS amplitude TARGET_RMS * 10^(db/20) ahead of the gain
  task automatic send_samples(input int count, input real level_db, input int tuner_at = -1);
    real scale;
    scale = TARGET_RMS * $pow(10.0, level_db / 20.0) / $sqrt(2.0);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      gain_valid  = 1'b1;
      gain_in.re  = sample_t'($rtoi(normal() * scale));
      gain_in.im  = sample_t'($rtoi(normal() * scale));
      gain_window = (bb_index % PERIOD) == 0;
      tuner_step  = (n == tuner_at);
      bb_index++;
      @(negedge clk);
      gain_valid  = 1'b0;
      gain_window = 1'b0;
      tuner_step  = 1'b0;
      repeat (BB_SLOT - 2) @(negedge clk);
    end
  endtask

  // Output power over a stretch, against the target
  real out_power = 0.0;
  int  out_count = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      out_power <= out_power + real'(out_data.re) ** 2 + real'(out_data.im) ** 2;
      out_count <= out_count + 1;
    end
  end

  task automatic measure(input int count, input real level_db, output real error_db);
    out_power = 0.0;
    out_count = 0;
    send_samples(count, level_db);
    repeat (BB_SLOT) @(negedge clk);
    error_db = 10.0 * $log10(out_power / real'(out_count) / (TARGET_RMS * TARGET_RMS));
  endtask

  task automatic check_phase(input string phase, input int low, input int high, input real error_db,
                             input real limit_db);
    $display("%s: %0d held steps, output %.3f dB from target", phase, steps, error_db);
    if (steps < low || steps > high) begin
      $error("%s: %0d held steps, expected %0d to %0d", phase, steps, low, high);
      failures++;
    end
    if (error_db > limit_db || error_db < -limit_db) begin
      $error("%s: output %.3f dB from target, limit %.3f dB", phase, error_db, limit_db);
      failures++;
    end
  endtask

  task automatic run_gain();
    real error_db;
    int  steps_before;

    // Settle unheld, then hold at the settled level
    gain_hold = 1'b0;
    send_samples(4 * 1024 + 8 * 16384, 3.0);
    gain_hold = 1'b1;
    measure(3 * 16384, 3.0, error_db);
    check_phase("static level", 0, 0, error_db, 0.5);

    // 1 dB up leaves the band, and the steps bring the level back into it
    send_samples(2 * 16384, 4.0);
    measure(16384, 4.0, error_db);
    check_phase("1 dB up", 1, 2, error_db, 0.625);

    // 0.4 dB down moves nothing
    steps_before = steps;
    send_samples(3 * 16384, 3.6);
    check_phase("0.4 dB down", steps_before, steps_before, 0.0, 1.0);

    send_samples(2 * 16384, 5.0);
    measure(16384, 5.0, error_db);
    check_phase("second 1 dB up", steps_before + 1, steps_before + 2, error_db, 0.625);

    // A tuner step of 2 dB down one window after a held step is described at
    // once, and the level it leaves is taken out in one step whatever the
    // band, eight windows after the tuner step
    steps_before = steps;
    while (windows - last_step_window < 1) send_samples(1, 5.0);
    send_samples(12 * PERIOD, 3.0, 0);
    measure(4 * PERIOD, 3.0, error_db);
    check_phase("tuner step", steps_before + 1, steps_before + 1, error_db, 0.3);
    if (tuner_steps != 1) begin
      $error("%0d tuner steps described, expected 1", tuner_steps);
      failures++;
    end

    gain_hold = 1'b0;
    send_samples(2 * PERIOD, 3.0);
  endtask

  // ===========================================================================
  // Tuner word
  // ===========================================================================
  logic                         adc_valid;
  logic signed [     ADC_W-1:0] adc_data;
  logic                         agc_bb_valid;
  logic                         agc_window;
  logic                         agc_hold;
  logic        [AGC_GAIN_W-1:0] agc_gain;
  logic                         agc_update;
  logic                         agc_tuner_step;
  fe_status_t                   agc_status;
  int                           tuner_updates = 0;
  int                           tuner_pulses = 0;
  int                           gain_at_hold;
  int                           adc_sample = 0;

  cdm_fe_agc u_agc (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (1'b0),
      .i_restart     (1'b0),
      .i_valid       (adc_valid),
      .i_data        (adc_data),
      .i_target      (12'd192),
      .i_window_log2 (4'd10),
      .i_gain_shift  (4'd1),
      .i_lock_band   (8'd8),
      .i_gain_init   (12'h800),
      .i_hold        (1'b0),
      .i_bb_valid    (agc_bb_valid),
      .i_window_start(agc_window),
      .i_mode        (MODE_2K),
      .i_gain_hold   (agc_hold),
      .i_tuner_band  (8'hC0),
      .i_tuner_allow (1'b1),
      .o_gain        (agc_gain),
      .o_update      (agc_update),
      .o_tuner_step  (agc_tuner_step),
      .o_tuner_delta (),
      .o_tuner_busy  (),
      .o_status      (agc_status)
  );

  // Baseband samples since the last window start of the tuner AGC
  int agc_since_window = -1;

  always @(posedge clk) begin
    if (rst_n && agc_window) begin
      agc_since_window <= 0;
    end else if (rst_n && agc_bb_valid && agc_since_window >= 0) begin
      agc_since_window <= agc_since_window + 1;
    end
  end

  // A word after fill is given only in the gap after a window, so that its
  // step reaches the FFT input in the guard and the next symbol is whole
  always @(posedge clk) begin
    if (rst_n && agc_update && agc_hold) begin
      $display("tuner word given %0d samples after a window start", agc_since_window);
      if (agc_since_window < TUNER_GAP_FIRST || agc_since_window > TUNER_GAP_LAST) begin
        $error("tuner word given %0d samples after a window start, gap %0d to %0d",
               agc_since_window, TUNER_GAP_FIRST, TUNER_GAP_LAST);
        failures++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && agc_update && agc_hold) tuner_updates <= tuner_updates + 1;
    if (rst_n && agc_tuner_step) begin
      tuner_pulses <= tuner_pulses + 1;
      if (!agc_update || !agc_hold) begin
        $error("tuner step pulse without an update after fill");
        failures++;
      end
    end
  end

  // Real ADC noise at level_db against 12 dB below full scale, scaled by the
  // tuner word at 1/16 dB per LSB
  task automatic send_adc(input int count, input real level_db);
    real scale;
    int  code;
    for (int n = 0; n < count; n++) begin
      scale = 2048.0 * $pow(10.0, (level_db - 12.0) / 20.0) *
          $pow(10.0, (real'(agc_gain) - 2048.0) / 320.0);
      code = $rtoi(normal() * scale);
      if (code > 2047) code = 2047;
      if (code < -2048) code = -2048;
      @(negedge clk);
      adc_valid = 1'b1;
      adc_data = ADC_W'(code);
      agc_bb_valid = (adc_sample % ADC_PER_BB) == 0;
      agc_window = agc_bb_valid && ((adc_sample / ADC_PER_BB) % PERIOD) == 0;
      adc_sample++;
      @(negedge clk);
      adc_valid = 1'b0;
      agc_bb_valid = 1'b0;
      agc_window = 1'b0;
      repeat (ADC_SLOT - 2) @(negedge clk);
    end
  endtask

  task automatic run_agc();
    agc_hold = 1'b0;
    send_adc(80 * 1024, 0.0);
    if (!agc_status.agc_lock) begin
      $error("tuner AGC not locked steps_before the hold");
      failures++;
    end

    // Hold rising while a word waits for its gap
    send_adc(1024, 1.0);
    for (int n = 0; n < 16 * 1024 && u_agc.gain_word == agc_gain; n++) send_adc(1, 1.0);
    if (u_agc.gain_word == agc_gain) begin
      $error("no tuner word waiting before the hold");
      failures++;
    end
    agc_hold = 1'b1;
    gain_at_hold = int'(agc_gain);
    send_adc(4, 1.0);
    if (u_agc.gain_word != agc_gain || int'(agc_gain) != gain_at_hold) begin
      $error("tuner word %0d waiting from before the hold, %0d given", u_agc.gain_word, agc_gain);
      failures++;
    end

    // 1.5 dB up stays inside the 3 dB tuner band
    send_adc(64 * 1024, 1.5);
    if (tuner_updates != 0) begin
      $error("tuner word moved %0d times inside its band", tuner_updates);
      failures++;
    end

    // 5 dB up leaves it: one change of about -5 dB
    send_adc(40 * 1024, 5.0);
    $display("tuner word %0d to %0d, %0d changes, %0d pulses", gain_at_hold, agc_gain,
             tuner_updates, tuner_pulses);
    if (tuner_updates != 1 || tuner_pulses != 1) begin
      $error("%0d tuner word changes and %0d pulses outside the band, expected 1", tuner_updates,
             tuner_pulses);
      failures++;
    end else if (int'(agc_gain) - gain_at_hold > -72 || int'(agc_gain) - gain_at_hold < -88) begin
      $error("tuner word moved by %0d/16 dB for a level 5 dB up", int'(agc_gain) - gain_at_hold);
      failures++;
    end
  endtask

  // ===========================================================================
  // Tuner word held back by the in-band gain
  // ===========================================================================
  // A fade of 14 dB while the in-band gain keeps the word waiting for three
  // spans. Every word after fill must stay within the 96/16 dB that the ratio
  // table describes, and the words together must still take the fade.
  localparam int WAIT_FADE_DB = 14;
  localparam int WAIT_WINDOWS = 48;
  localparam int WAIT_STEP_LIMIT = 96;
  // The tuner band of 0xC0 leaves up to 3 dB to the in-band gain
  localparam int WAIT_BAND = 48;
  localparam int WAIT_SLACK = 8;

  logic                         wait_adc_valid;
  logic signed [     ADC_W-1:0] wait_adc_data;
  logic                         wait_bb_valid;
  logic                         wait_window;
  logic                         wait_hold;
  logic                         wait_allow;
  logic        [AGC_GAIN_W-1:0] wait_gain;
  logic                         wait_update;
  logic                         wait_tuner_step;
  logic signed [  AGC_GAIN_W:0] wait_delta;
  fe_status_t                   wait_status;
  int                           wait_sample = 0;
  int                           wait_words = 0;
  int                           wait_largest = 0;
  int                           wait_before;

  cdm_fe_agc u_wait (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (1'b0),
      .i_restart     (1'b0),
      .i_valid       (wait_adc_valid),
      .i_data        (wait_adc_data),
      .i_target      (12'd192),
      .i_window_log2 (4'd10),
      .i_gain_shift  (4'd1),
      .i_lock_band   (8'd8),
      .i_gain_init   (12'h800),
      .i_hold        (1'b0),
      .i_bb_valid    (wait_bb_valid),
      .i_window_start(wait_window),
      .i_mode        (MODE_2K),
      .i_gain_hold   (wait_hold),
      .i_tuner_band  (8'hC0),
      .i_tuner_allow (wait_allow),
      .o_gain        (wait_gain),
      .o_update      (wait_update),
      .o_tuner_step  (wait_tuner_step),
      .o_tuner_delta (wait_delta),
      .o_tuner_busy  (),
      .o_status      (wait_status)
  );

  always @(posedge clk) begin
    if (rst_n && wait_tuner_step) begin
      wait_words <= wait_words + 1;
      if (int'(wait_delta) > wait_largest || -int'(wait_delta) > wait_largest) begin
        wait_largest <= (wait_delta < 0) ? -int'(wait_delta) : int'(wait_delta);
      end
      $display("held-back tuner word moved by %0d/16 dB", wait_delta);
      if (wait_delta > WAIT_STEP_LIMIT || wait_delta < -WAIT_STEP_LIMIT) begin
        $error("tuner word moved by %0d/16 dB after fill, limit %0d", wait_delta,
               WAIT_STEP_LIMIT);
        failures++;
      end
    end
  end

  task automatic send_wait(input int count, input real level_db);
    real scale;
    int  code;
    for (int n = 0; n < count; n++) begin
      scale = 2048.0 * $pow(10.0, (level_db - 12.0) / 20.0) *
          $pow(10.0, (real'(wait_gain) - 2048.0) / 320.0);
      code = $rtoi(normal() * scale);
      if (code > 2047) code = 2047;
      if (code < -2048) code = -2048;
      @(negedge clk);
      wait_adc_valid = 1'b1;
      wait_adc_data = ADC_W'(code);
      wait_bb_valid = (wait_sample % ADC_PER_BB) == 0;
      wait_window = wait_bb_valid && ((wait_sample / ADC_PER_BB) % PERIOD) == 0;
      wait_sample++;
      @(negedge clk);
      wait_adc_valid = 1'b0;
      wait_bb_valid = 1'b0;
      wait_window = 1'b0;
      repeat (ADC_SLOT - 2) @(negedge clk);
    end
  endtask

  task automatic run_wait();
    wait_hold  = 1'b0;
    wait_allow = 1'b1;
    send_wait(80 * 1024, 0.0);
    wait_hold   = 1'b1;
    wait_before = int'(wait_gain);

    // The fade starts while the in-band gain holds the word back
    wait_allow  = 1'b0;
    send_wait(WAIT_WINDOWS * 1024, -real'(WAIT_FADE_DB));
    wait_allow = 1'b1;
    send_wait(120 * 1024, -real'(WAIT_FADE_DB));
    $display("held-back tuner word %0d to %0d in %0d words, largest %0d", wait_before, wait_gain,
             wait_words, wait_largest);
    if (wait_words < 2) begin
      $error("%0d tuner words for a fade of %0d dB", wait_words, WAIT_FADE_DB);
      failures++;
    end
    if (int'(wait_gain) - wait_before < 16 * WAIT_FADE_DB - WAIT_BAND - WAIT_SLACK
        || int'(wait_gain) - wait_before > 16 * WAIT_FADE_DB + WAIT_SLACK) begin
      $error("tuner word moved by %0d/16 dB for a fade of %0d dB", int'(wait_gain) - wait_before,
             WAIT_FADE_DB);
      failures++;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rst_n        = 1'b0;
    gain_valid   = 1'b0;
    gain_in      = '0;
    gain_window  = 1'b0;
    gain_hold    = 1'b0;
    tuner_step   = 1'b0;
    adc_valid    = 1'b0;
    adc_data     = '0;
    agc_bb_valid = 1'b0;
    agc_window   = 1'b0;
    agc_hold     = 1'b0;
    wait_adc_valid = 1'b0;
    wait_adc_data  = '0;
    wait_bb_valid  = 1'b0;
    wait_window    = 1'b0;
    wait_hold      = 1'b0;
    wait_allow     = 1'b1;
    void'($urandom(17));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      run_gain();
      run_agc();
      run_wait();
    join
    $display("METRIC fe_hold held_steps %0d tuner_changes %0d", steps, tuner_updates);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d failures", failures);
    end
    $finish;
  end

endmodule
