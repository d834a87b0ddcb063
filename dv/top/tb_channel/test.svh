// =============================================================================
// test.svh : self-check of the channel and tuner models
// =============================================================================

// Replaces the transmitted signal with a constant, so the IF carries the
// tuner's own frequency alone
class tb_channel_tone_stage extends cdm_chan_stage;
  virtual function void process(ref real re, ref real im);
    re = 1.0;
    im = 0.0;
  endfunction

  virtual function real output_power(real input_power);
    return 1.0;
  endfunction

  virtual function string describe();
    return "tone";
  endfunction

  virtual function bit carrier_shift(output real spacings);
    spacings = 0.0;
    return 1'b1;
  endfunction
endclass

// The DUT stays in reset. Each model is run on its own and its output is
// compared with the law it stands for.
class tb_channel extends cdm_top_test;
  // Rayleigh autocorrelation
  localparam real RAYLEIGH_RATE = 1000.0;
  localparam real RAYLEIGH_DOPPLER = 10.0;
  localparam int unsigned RAYLEIGH_SEEDS = 128;
  localparam int unsigned RAYLEIGH_STARTS = 256;
  localparam real RAYLEIGH_SPAN = 1000.0;
  localparam int unsigned LAGS = 31;
  localparam real LAG_STEP = 0.1;
  localparam real J0_TOLERANCE = 0.05;
  localparam int unsigned J0_POINTS = 256;

  // Wiener phase
  localparam real NOISE_RATE = 1000.0;
  localparam real LINEWIDTH = 10.0;
  localparam int unsigned NOISE_SAMPLES = 200000;
  localparam int unsigned NOISE_LAG = 10;
  localparam real NOISE_TOLERANCE = 0.05;
  localparam real DRIFT_LIMIT = 3.0e-3;

  // Tuner oscillator
  localparam real TUNER_PPM = 100.0;
  localparam int unsigned TUNER_SAMPLES = 40000;
  localparam real TUNER_TOLERANCE = 1.0e-3;

  int unsigned errors = 0;

  function new();
    super.new("tb_channel");
  endfunction

  local function void check(bit ok, string message);
    if (!ok) begin
      $error("%s: %s", name, message);
      errors++;
    end
  endfunction

  // J0(x) as (1/pi) times the integral of cos(x·sin t) over [0, pi), by the
  // midpoint rule, which converges fast on a periodic integrand
  local function real bessel_j0(real x);
    real sum = 0.0;
    for (int unsigned i = 0; i < J0_POINTS; i++) begin
      sum += $cos(x * $sin(PI * (real'(i) + 0.5) / J0_POINTS));
    end
    return sum / J0_POINTS;
  endfunction

  // ---------------------------------------------------------------------------
  // Rayleigh path against J0
  // ---------------------------------------------------------------------------
  local task automatic check_rayleigh();
    cdm_rayleigh_stage stage;
    cdm_rng            draw = new(77);
    real               sum_re                                                    [LAGS];
    real               sum_im                                                    [LAGS];
    real               lag_samples = RAYLEIGH_RATE / RAYLEIGH_DOPPLER * LAG_STEP;
    real               worst = 0.0;
    real               worst_im = 0.0;
    real               worst_at = 0.0;
    real               estimate;
    real               error;
    real               g0_re;
    real               g0_im;
    real               g_re;
    real               g_im;
    longint            start;

    foreach (sum_re[k]) begin
      sum_re[k] = 0.0;
      sum_im[k] = 0.0;
    end
    for (int unsigned seed = 1; seed <= RAYLEIGH_SEEDS; seed++) begin
      stage = new(RAYLEIGH_RATE, 64'(seed));
      stage.add(0, 0.0, RAYLEIGH_DOPPLER);
      for (int unsigned s = 0; s < RAYLEIGH_STARTS; s++) begin
        start = longint'(draw.uniform() * RAYLEIGH_SPAN * RAYLEIGH_RATE / RAYLEIGH_DOPPLER);
        stage.gain(0, start, g0_re, g0_im);
        for (int unsigned k = 0; k < LAGS; k++) begin
          stage.gain(0, start + longint'(k * lag_samples), g_re, g_im);
          sum_re[k] += g_re * g0_re + g_im * g0_im;
          sum_im[k] += g_im * g0_re - g_re * g0_im;
        end
      end
    end
    for (int unsigned k = 0; k < LAGS; k++) begin
      estimate = sum_re[k] / (RAYLEIGH_SEEDS * RAYLEIGH_STARTS);
      error = estimate - bessel_j0(2.0 * PI * k * LAG_STEP);
      if ((error < 0.0 ? -error : error) > worst) begin
        worst = (error < 0.0) ? -error : error;
        worst_at = k * LAG_STEP;
      end
      estimate = sum_im[k] / (RAYLEIGH_SEEDS * RAYLEIGH_STARTS);
      if ((estimate < 0.0 ? -estimate : estimate) > worst_im) begin
        worst_im = (estimate < 0.0) ? -estimate : estimate;
      end
    end
    $display("METRIC %s rayleigh_j0_error %.4f at fd_tau %.1f imaginary %.4f tolerance %.2f", name,
             worst, worst_at, worst_im, J0_TOLERANCE);
    check(worst <= J0_TOLERANCE, $sformatf(
          "autocorrelation %.4f from J0 at fd·tau %.1f", worst, worst_at));
    check(worst_im <= J0_TOLERANCE, $sformatf(
          "autocorrelation has an imaginary part of %.4f", worst_im));
  endtask

  // ---------------------------------------------------------------------------
  // Wiener phase against its linewidth
  // ---------------------------------------------------------------------------
  local task automatic check_phase_noise();
    cdm_phase_noise_stage stage = new(LINEWIDTH, NOISE_RATE, 5);
    real                  phase = 0.0;
    real                  previous = 0.0;
    real                  window_start = 0.0;
    real                  step;
    real                  re;
    real                  im;
    real                  squares = 0.0;
    real                  ratio;
    real                  drift;
    int unsigned          windows = 0;

    for (int unsigned n = 0; n < NOISE_SAMPLES; n++) begin
      re = 1.0;
      im = 0.0;
      stage.process(re, im);
      step = $atan2(im, re) - previous;
      step = step - 2.0 * PI * $floor((step + PI) / (2.0 * PI));
      phase += (n == 0) ? 0.0 : step;
      previous = $atan2(im, re);
      if (n % NOISE_LAG == 0) begin
        if (n > 0) begin
          squares += (phase - window_start) * (phase - window_start);
          windows++;
        end
        window_start = phase;
      end
    end
    ratio = squares / windows / (2.0 * PI * LINEWIDTH * NOISE_LAG / NOISE_RATE);
    drift = phase / (NOISE_SAMPLES - 1);
    $display("METRIC %s phase_noise_variance_ratio %.4f tolerance %.2f mean_step %.2e limit %.1e",
             name, ratio, NOISE_TOLERANCE, drift, DRIFT_LIMIT);
    check(ratio >= 1.0 - NOISE_TOLERANCE && ratio <= 1.0 + NOISE_TOLERANCE, $sformatf(
          "phase increment variance %.4f of 2·pi·linewidth·tau", ratio));
    check((drift < 0.0 ? -drift : drift) <= DRIFT_LIMIT, $sformatf(
          "Wiener phase drifts by %.2e rad a sample", drift));
  endtask

  // ---------------------------------------------------------------------------
  // Switched paths
  // ---------------------------------------------------------------------------
  local task automatic check_switching();
    cdm_echo_stage     echoes = new();
    cdm_rayleigh_stage fading = new(RAYLEIGH_RATE, 9);
    real               re;
    real               im;
    real               expected;
    int unsigned       wrong = 0;

    echoes.add(3, 0.5, 0.0);
    echoes.switch_path(0, 1'b1, 100);
    echoes.switch_path(0, 1'b0, 200);
    for (int n = 0; n < 300; n++) begin
      re = 1.0;
      im = 0.0;
      echoes.process(re, im);
      expected = (n >= 100 && n < 200) ? 1.5 : 1.0;
      if (re != expected || im != 0.0) wrong++;
    end
    check(wrong == 0, $sformatf("%0d echo samples wrong around the switches", wrong));

    wrong = 0;
    fading.add(0, 0.0, RAYLEIGH_DOPPLER);
    fading.switch_path(0, 1'b1, 50);
    fading.switch_path(0, 1'b0, 150);
    for (int n = 0; n < 200; n++) begin
      re = 1.0;
      im = 0.0;
      fading.process(re, im);
      if ((n >= 50 && n < 150) != (re != 0.0 || im != 0.0)) wrong++;
    end
    check(wrong == 0, $sformatf("%0d Rayleigh samples wrong around the switches", wrong));
    $display("%s: switched echo and Rayleigh path checked", name);
  endtask

  // ---------------------------------------------------------------------------
  // Tuner oscillator against the declared carrier offset
  // ---------------------------------------------------------------------------
  local task automatic measure_tuner(bit own_oscillator, output real measured,
                                     output real declared);
    cdm_top_env           env = new_env();
    tb_channel_tone_stage tone = new();
    real                  block_re = 0.0;
    real                  block_im = 0.0;
    real                  last_re = 0.0;
    real                  last_im = 0.0;
    real                  turn_re = 0.0;
    real                  turn_im = 0.0;
    real                  x;
    real                  adc_per_baseband;

    env.config_h.mode  = MODE_8K;
    env.config_h.guard = GUARD_1_32;
    env.build();
    env.source.sampling_offset_ppm = TUNER_PPM;
    env.source.tuner_oscillator = own_oscillator;
    env.source.channel.stages.push_back(tone);
    env.source.start();
    void'(env.source.channel.declared_offset(declared));

    // Mixed down by exp(-j·pi·n/2), summed over four samples to cancel the
    // image at half the ADC rate, then turned block by block
    for (int unsigned n = 0; n < TUNER_SAMPLES; n++) begin
      x = env.source.converter.next_sample();
      case (n % 4)
        0: block_re += x;
        1: block_im -= x;
        2: block_re -= x;
        default: block_im += x;
      endcase
      if (n % 4 == 3) begin
        if (n > 3) begin
          turn_re += block_re * last_re + block_im * last_im;
          turn_im += block_im * last_re - block_re * last_im;
        end
        last_re  = block_re;
        last_im  = block_im;
        block_re = 0.0;
        block_im = 0.0;
      end
    end
    adc_per_baseband = ADC_RATE_MHZ /
        (BASEBAND_RATE_MHZ * bandwidth_mhz(env.config_h.bandwidth) / 8.0);
    measured = $atan2(turn_im, turn_re) / (2.0 * PI * 4.0) * adc_per_baseband * env.config_h.nu();
  endtask

  local task automatic check_tuner();
    real measured;
    real declared;
    real error;

    measure_tuner(1'b1, measured, declared);
    error = measured - declared;
    $display("METRIC %s tuner_offset measured %.5f declared %.5f spacings at %.0f ppm, 8K", name,
             measured, declared, TUNER_PPM);
    check((error < 0.0 ? -error : error) <= TUNER_TOLERANCE, $sformatf(
          "tuner offset %.5f spacings, %.5f declared", measured, declared));
    check(declared > 0.819 && declared < 0.820, $sformatf(
          "declared tuner offset %.5f spacings, 0.8192 for 100 ppm in 8K", declared));

    measure_tuner(1'b0, measured, declared);
    $display("METRIC %s tuner_offset measured %.5f declared %.5f spacings, IF locked to the ADC",
             name, measured, declared);
    check((measured < 0.0 ? -measured : measured) <= TUNER_TOLERANCE && declared == 0.0, $sformatf(
          "offset %.5f spacings with the IF locked to the ADC clock", measured));
  endtask

  task body();
    check_rayleigh();
    check_phase_noise();
    check_switching();
    check_tuner();
    if (errors == 0) $display("TEST PASSED");
    else $error("%s: %0d failures", name, errors);
  endtask
endclass
