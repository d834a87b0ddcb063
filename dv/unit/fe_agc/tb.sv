// =============================================================================
// tb.sv : tuner AGC testbench with a tuner and ADC model
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 5_000_000;
  localparam logic [AGC_GAIN_W-1:0] GAIN_RESET = 12'h800;
  localparam int unsigned SETTLE_CYCLES = 8;

  logic                         clk;
  logic                         rst_n;
  logic                         flush;
  logic                         restart;
  logic                         adc_valid;
  logic signed [     ADC_W-1:0] adc_data;
  logic                         hold;
  logic        [          11:0] target;
  logic        [           3:0] window_log2;
  logic        [           3:0] gain_shift;
  logic        [           7:0] lock_band;
  logic        [AGC_GAIN_W-1:0] gain_init;
  logic        [AGC_GAIN_W-1:0] agc_gain;
  logic                         agc_update;
  logic                         bb_valid;
  cplx_t                        bb_data;
  fe_status_t                   status;

  string                        outdir;
  int                           wave_file;
  int                           control_file;
  int                           adc_log;
  int                           window_log;
  int                           failures;
  int                           cycle;
  int                           tuner_gain;
  int                           updates;
  int                           clipped;

  cdm_fe dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_adc_valid      (adc_valid),
      .i_adc_data       (adc_data),
      .i_bandwidth      (BW_8MHZ),
      .i_agc_target     (target),
      .i_agc_window_log2(window_log2),
      .i_agc_gain_shift (gain_shift),
      .i_agc_lock_band  (lock_band),
      .i_agc_gain_init  (gain_init),
      .i_agc_hold       (hold),
      .i_agc_restart    (restart),
      .i_dc_shift       (4'd10),
      .i_bb_target      (12'd2048),
      .i_nco_mode       (MODE_2K),
      .i_nco_word       ('0),
      .i_nco_update     (1'b0),
      .i_sfo_word       ('0),
      .i_sfo_update     (1'b0),
      .i_window_start   (1'b0),
      .i_gain_hold      (1'b0),
      .i_bb_band        (8'h20),
      .i_bb_hyst        (8'h08),
      .i_tuner_band     (8'hC0),
      .o_agc_gain       (agc_gain),
      .o_agc_update     (agc_update),
      .o_bb_valid       (bb_valid),
      .o_bb_data        (bb_data),
      .o_status         (status)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Tuner model and update check
  // ---------------------------------------------------------------------------
  // The tuner takes a new gain on every update pulse, and every pulse must
  // carry a new value.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
    if (rst_n && agc_update) begin
      if (int'(agc_gain) == tuner_gain) begin
        $error("update pulse without a gain change at %0d", agc_gain);
        failures++;
      end
      if (hold) begin
        $error("update pulse while held");
        failures++;
      end
      tuner_gain <= int'(agc_gain);
      updates    <= updates + 1;
    end
  end

  function automatic int adc_of(input real value);
    real scaled;
    int  rounded;
    scaled  = value * $pow(10.0, real'(tuner_gain - int'(gain_init)) / 320.0);
    rounded = $rtoi(scaled + ((scaled >= 0.0) ? 0.5 : -0.5));
    if (rounded > 2047) begin
      return 2047;
    end
    if (rounded < -2048) begin
      return -2048;
    end
    return rounded;
  endfunction

  // A flush alone must leave the word and the tuner alone. With a restart the
  // word returns to the initial gain within four clocks, with one update if it
  // changes.
  task automatic flush_gain(input logic with_restart);
    int                    updates_before;
    logic [AGC_GAIN_W-1:0] gain_before;
    logic [AGC_GAIN_W-1:0] gain_early;
    updates_before = updates;
    gain_before    = agc_gain;
    flush          = 1'b1;
    restart        = with_restart;
    repeat (2) @(negedge clk);
    flush   = 1'b0;
    restart = 1'b0;
    repeat (2) @(negedge clk);
    gain_early = agc_gain;
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (with_restart) begin
      if (gain_early != gain_init || agc_gain != gain_init ||
          updates - updates_before != int'(gain_before != gain_init)) begin
        $error("gain %0d, then %0d with %0d updates after a restart, expected %0d and %0d",
               gain_early, agc_gain, updates - updates_before, gain_init,
               int'(gain_before != gain_init));
        failures++;
      end
    end else if (agc_gain != gain_before || updates != updates_before) begin
      $error("gain %0d and %0d updates after a flush, expected %0d unchanged", agc_gain,
             updates - updates_before, gain_before);
      failures++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Ends of the gain range
  // ---------------------------------------------------------------------------
  // A constant ADC code after a restart from init_value, checked at every
  // window end against G = G + e*2^(16 - shift) clamped to 0 to 4095.99, with
  // the window power computed from the code. The tuner model is bypassed.
  function automatic int power_of(input int code);
    real mean;
    int  power;
    if (code == 0) begin
      return 4095;
    end
    mean  = real'(code) * real'(code);
    power = $rtoi($floor(160.0 * $log10(real'(1 << 22) / mean) + 0.5));
    return (power < 0) ? 0 : (power > 4095) ? 4095 : power;
  endfunction

  task automatic range_case(input string name, input int code, input int target_value,
                            input int shift_value, input int init_value, input int windows);
    longint model;
    longint top;
    int     window;
    int     error;
    window     = 1 << window_log2;
    target     = 12'(target_value);
    gain_shift = 4'(shift_value);
    gain_init  = AGC_GAIN_W'(init_value);
    hold       = 1'b0;
    flush_gain(1'b1);
    top   = (longint'(1) << (AGC_GAIN_W + 16)) - 1;
    model = longint'(init_value) << 16;
    error = power_of(code) - target_value;
    for (int k = 0; k <= windows * window + 2; k++) begin
      if (k % window == 2 && k > window) begin
        model = model + ((longint'(error) << 16) >>> shift_value);
        model = (model < 0) ? 0 : (model > top) ? top : model;
        if (int'(agc_gain) != int'(model >>> 16) || status.adc_power != 12'(power_of(code))) begin
          $error("%s window %0d: gain %h power %0d, expected %h and %0d", name, k / window - 1,
                 agc_gain, status.adc_power, int'(model >>> 16), power_of(code));
          failures++;
        end
      end
      adc_valid = 1'b1;
      adc_data  = ADC_W'(code);
      @(negedge clk);
      adc_valid = 1'b0;
      repeat (ADC_PERIOD - 1) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    int total, phases, window, base, phase, code, segment;
    int window_log2_value, target_value, shift_value, band_value, init_value;
    int starts[8], holds[8], flushes[8];
    real value;
    failures  = 0;
    cycle     = 0;
    updates   = 0;
    clipped   = 0;
    rst_n     = 1'b0;
    flush     = 1'b0;
    restart   = 1'b0;
    hold      = 1'b0;
    adc_valid = 1'b0;
    adc_data  = '0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    wave_file    = $fopen({outdir, "/wave.txt"}, "r");
    control_file = $fopen({outdir, "/control.txt"}, "r");
    adc_log      = $fopen({outdir, "/adc_log.txt"}, "w");
    window_log   = $fopen({outdir, "/window_log.txt"}, "w");
    if (wave_file == 0 || control_file == 0 || adc_log == 0 || window_log == 0) begin
      $fatal(1, "cannot open the case files in %s", outdir);
    end
    void'($fscanf(
        control_file,
        "%d %d %d %d %d %d",
        total,
        window_log2_value,
        target_value,
        shift_value,
        band_value,
        init_value
    ));
    void'($fscanf(control_file, "%d", phases));
    for (int p = 0; p < phases; p++) begin
      void'($fscanf(control_file, "%d %d %d", starts[p], holds[p], flushes[p]));
    end
    window_log2 = 4'(window_log2_value);
    target      = 12'(target_value);
    gain_shift  = 4'(shift_value);
    lock_band   = 8'(band_value);
    gain_init   = AGC_GAIN_W'(init_value);
    window      = 1 << window_log2_value;
    tuner_gain  = int'(GAIN_RESET);
    repeat (8) @(negedge clk);
    if (agc_gain != GAIN_RESET) begin
      $error("gain %0d in reset, expected %0d", agc_gain, GAIN_RESET);
      failures++;
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (agc_gain != GAIN_RESET || updates != 0) begin
      $error("gain %0d and %0d updates after reset, expected %0d", agc_gain, updates, GAIN_RESET);
      failures++;
    end
    flush_gain(1'b1);
    base    = 0;
    phase   = 0;
    segment = 0;
    for (int n = 0; n < total; n++) begin
      // Hold moves half a window after the level step, so the update that
      // closes a window always sees the hold of that window's phase
      if (phase > 0 && n == starts[phase-1] + window / 2) begin
        hold = holds[phase-1][0];
      end
      if (phase < phases && flushes[phase] != 0 && n == starts[phase] - window / 2) begin
        flush_gain(1'b0);
        clipped = 0;
      end
      if (phase < phases && n == starts[phase]) begin
        if (flushes[phase] != 0) begin
          if (status.clip_count != COUNT_W'(clipped)) begin
            $error("clip count %0d before flush, expected %0d", status.clip_count, clipped);
            failures++;
          end
          flush_gain(1'b1);
          base    = n;
          clipped = 0;
          segment++;
        end
        phase++;
      end
      if ((n - base) % window == 2 && n - base > window) begin
        $fdisplay(window_log, "%0d %0d %0d %0d %0d", segment, (n - base) / window - 1,
                  status.adc_power, agc_gain, status.agc_lock);
      end
      void'($fscanf(wave_file, "%f", value));
      code = adc_of(value);
      if (code == 2047 || code == -2048) begin
        clipped++;
      end
      $fdisplay(adc_log, "%0d %0d", segment, code);
      adc_valid = 1'b1;
      adc_data  = ADC_W'(code);
      @(negedge clk);
      adc_valid = 1'b0;
      repeat (ADC_PERIOD - 1) @(negedge clk);
    end
    if (status.clip_count != COUNT_W'(clipped)) begin
      $error("clip count %0d, expected %0d", status.clip_count, clipped);
      failures++;
    end

    // no signal at the top of the range and full scale at the bottom, at the
    // reset loop gain and at 2^0
    window_log2 = 4'd10;
    lock_band   = 8'd8;
    range_case("top", 0, 224, 4, 'hF00, 4);
    range_case("top at 2^0", 0, 224, 0, 'hF00, 3);
    range_case("bottom", -2048, 224, 4, 'h00F, 4);
    range_case("bottom at 2^0", -2048, 224, 0, 'h0F0, 3);
    range_case("bottom at 2^0, full error", -2048, 4095, 0, 'hF00, 3);

    // a reset of one cycle returns the word to its reset value
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (agc_gain != GAIN_RESET) begin
      $error("gain %0d after a one-cycle reset, expected %0d", agc_gain, GAIN_RESET);
      failures++;
    end
    $fclose(adc_log);
    $fclose(window_log);
    $display("updates %0d", updates);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d failures", failures);
    end
    $finish;
  end

endmodule
