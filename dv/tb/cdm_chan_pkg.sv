// =============================================================================
// cdm_chan_pkg.sv : channel, IF conversion, tuner and ADC models
// =============================================================================

package cdm_chan_pkg;
  import cdm_pkg::*;
  import cdm_tx_pkg::*;

  localparam real ADC_RATE_MHZ = 256.0 / 7.0;
  localparam real BASEBAND_RATE_MHZ = 64.0 / 7.0;
  localparam int ADC_MAX = (1 << (ADC_W - 1)) - 1;
  localparam int ADC_MIN = -(1 << (ADC_W - 1));

  // ===========================================================================
  // Channel stages
  // ===========================================================================
  // Each stage works on one complex baseband sample at a time and reports how
  // it changes the mean power, which sets the ADC level before any sample runs.
  virtual class cdm_chan_stage;
    pure virtual function void process(ref real re, ref real im);
    pure virtual function real output_power(real input_power);
    pure virtual function string describe();

    // Frequency offset that the stage puts on the signal at the present
    // sample, in carrier spacings. It returns 0 for a stage that does not
    // declare one, which leaves the lock invariant undecided.
    virtual function bit carrier_shift(output real spacings);
      spacings = 0.0;
      return 1'b0;
    endfunction
  endclass

  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // Static echoes beside a unit main path. Each echo is present from its
  // on_sample up to its off_sample, counted in baseband samples from the
  // first one sent.
  class cdm_echo_stage extends cdm_chan_stage;
    int unsigned       delays    [ $];
    real               gain_re   [ $];
    real               gain_im   [ $];
    longint            on_sample [ $];
    longint            off_sample[ $];
    real               main_gain = 1.0;
    local real         history_re[];
    local real         history_im[];
    local int unsigned head;
    local longint      count     = 0;

    function void add(int unsigned delay, real amplitude, real phase_deg);
      delays.push_back(delay);
      gain_re.push_back(amplitude * $cos(phase_deg * PI / 180.0));
      gain_im.push_back(amplitude * $sin(phase_deg * PI / 180.0));
      on_sample.push_back(0);
      off_sample.push_back(NEVER);
      resize();
    endfunction

    // Switches echo `path` on or off at baseband sample `at`
    function void switch_path(int unsigned path, bit on, longint at);
      if (on) begin
        on_sample[path]  = at;
        off_sample[path] = NEVER;
      end else begin
        off_sample[path] = at;
      end
    endfunction

    function bit present(int unsigned path);
      return count >= on_sample[path] && count < off_sample[path];
    endfunction

    local function void resize();
      int unsigned longest = 0;
      foreach (delays[i]) if (delays[i] > longest) longest = delays[i];
      history_re = new[longest + 1];
      history_im = new[longest + 1];
      foreach (history_re[i]) begin
        history_re[i] = 0.0;
        history_im[i] = 0.0;
      end
      head = 0;
    endfunction

    virtual function void process(ref real re, ref real im);
      int unsigned size = history_re.size();
      real         out_re = main_gain * re;
      real         out_im = main_gain * im;
      int unsigned slot;
      history_re[head] = re;
      history_im[head] = im;
      foreach (delays[i]) begin
        if (!present(i)) continue;
        slot = (head + size - delays[i]) % size;
        out_re += gain_re[i] * history_re[slot] - gain_im[i] * history_im[slot];
        out_im += gain_re[i] * history_im[slot] + gain_im[i] * history_re[slot];
      end
      head = (head + 1) % size;
      count++;
      re   = out_re;
      im   = out_im;
    endfunction

    // Power at the first sample, which sets the ADC level
    virtual function real output_power(real input_power);
      real total = main_gain * main_gain;
      foreach (gain_re[i]) begin
        if (on_sample[i] <= 0 && off_sample[i] > 0) begin
          total += gain_re[i] * gain_re[i] + gain_im[i] * gain_im[i];
        end
      end
      return input_power * total;
    endfunction

    virtual function string describe();
      string text = "[";
      foreach (delays[i]) begin
        text = {
          text,
          $sformatf("%s[%0d, %.6f, %.6f]", (i == 0) ? "" : ", ", delays[i], gain_re[i], gain_im[i])
        };
      end
      return {text, "]"};
    endfunction

    virtual function bit carrier_shift(output real spacings);
      spacings = 0.0;
      return 1'b1;
    endfunction
  endclass

  // Static echoes at delays in fractions of a baseband sample, beside a unit
  // main path. Each echo is read from the history through a Kaiser-windowed
  // sinc (beta 9, 64 taps) centred on its delay, the kernel of the IF
  // converter, so a delay must be at least half the taps.
  class cdm_fractional_echo_stage extends cdm_chan_stage;
    localparam int HALF_TAPS = 32;
    localparam real KAISER_BETA = 9.0;

    real               delays [$];
    real               gain_re[$];
    real               gain_im[$];
    local int          whole  [$];
    local real         taps   [$][2*HALF_TAPS];
    local real         history_re[];
    local real         history_im[];
    local int unsigned head;

    local function real bessel_i0(real x);
      real sum = 1.0;
      real term = 1.0;
      for (int k = 1; k < 40; k++) begin
        term = term * (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
      end
      return sum;
    endfunction

    // Tap j weighs the input sample whole + j - HALF_TAPS + 1 samples back
    function void add(real delay, real amplitude, real phase_rad);
      real kernel[2*HALF_TAPS];
      int  base = int'($floor(delay));
      real fraction = delay - real'(base);
      real t;
      real ratio;
      int  longest = 0;
      if (base < HALF_TAPS) $fatal(1, "echo delay %.3f under %0d samples", delay, HALF_TAPS);
      foreach (kernel[j]) begin
        t = real'(j - HALF_TAPS + 1) - fraction;
        ratio = t / HALF_TAPS;
        kernel[j] = (ratio * ratio >= 1.0) ? 0.0 :
            ((t == 0.0) ? 1.0 : $sin(PI * t) / (PI * t)) *
            bessel_i0(KAISER_BETA * $sqrt(1.0 - ratio * ratio)) / bessel_i0(KAISER_BETA);
      end
      delays.push_back(delay);
      gain_re.push_back(amplitude * $cos(phase_rad));
      gain_im.push_back(amplitude * $sin(phase_rad));
      whole.push_back(base);
      taps.push_back(kernel);
      foreach (whole[i]) if (whole[i] + HALF_TAPS > longest) longest = whole[i] + HALF_TAPS;
      history_re = new[longest + 1];
      history_im = new[longest + 1];
      foreach (history_re[i]) begin
        history_re[i] = 0.0;
        history_im[i] = 0.0;
      end
      head = 0;
    endfunction

    virtual function void process(ref real re, ref real im);
      int unsigned size = history_re.size();
      real         out_re = re;
      real         out_im = im;
      real         echo_re;
      real         echo_im;
      int unsigned slot;
      history_re[head] = re;
      history_im[head] = im;
      foreach (delays[i]) begin
        echo_re = 0.0;
        echo_im = 0.0;
        for (int j = 0; j < 2 * HALF_TAPS; j++) begin
          slot = (head + size - (whole[i] + j - HALF_TAPS + 1)) % size;
          echo_re += taps[i][j] * history_re[slot];
          echo_im += taps[i][j] * history_im[slot];
        end
        out_re += gain_re[i] * echo_re - gain_im[i] * echo_im;
        out_im += gain_re[i] * echo_im + gain_im[i] * echo_re;
      end
      head = (head + 1) % size;
      re = out_re;
      im = out_im;
    endfunction

    virtual function real output_power(real input_power);
      real total = 1.0;
      foreach (gain_re[i]) total += gain_re[i] * gain_re[i] + gain_im[i] * gain_im[i];
      return input_power * total;
    endfunction

    virtual function string describe();
      string text = "[";
      foreach (delays[i]) begin
        text = {
          text,
          $sformatf("%s[%.3f, %.6f, %.6f]", (i == 0) ? "" : ", ", delays[i], gain_re[i], gain_im[i])
        };
      end
      return {text, "]"};
    endfunction

    virtual function bit carrier_shift(output real spacings);
      spacings = 0.0;
      return 1'b1;
    endfunction
  endclass

  // Carrier offset in carrier spacings
  class cdm_carrier_offset_stage extends cdm_chan_stage;
    real          offset;
    local real    step;
    local longint count;

    function new(real offset, int unsigned nu);
      this.offset = offset;
      step = 2.0 * PI * offset / nu;
      count = 0;
    endfunction

    virtual function void process(ref real re, ref real im);
      real angle = step * count;
      real rotated_re = re * $cos(angle) - im * $sin(angle);
      real rotated_im = re * $sin(angle) + im * $cos(angle);
      re = rotated_re;
      im = rotated_im;
      count++;
    endfunction

    virtual function real output_power(real input_power);
      return input_power;
    endfunction

    virtual function string describe();
      return $sformatf("%.6f", offset);
    endfunction

    virtual function bit carrier_shift(output real spacings);
      spacings = offset;
      return 1'b1;
    endfunction
  endclass

  // Signal scaled by a gain between two baseband sample counts, 0 for a deep
  // fade or a lost signal. Stages after it (noise) still run.
  class cdm_fade_stage extends cdm_chan_stage;
    longint       start_sample;
    longint       end_sample;
    real          gain;
    local longint count;

    function new(longint start_sample, longint end_sample, real gain = 0.0);
      this.start_sample = start_sample;
      this.end_sample = end_sample;
      this.gain = gain;
      count = 0;
    endfunction

    virtual function void process(ref real re, ref real im);
      if (count >= start_sample && count < end_sample) begin
        re = gain * re;
        im = gain * im;
      end
      count++;
    endfunction

    virtual function real output_power(real input_power);
      return input_power;
    endfunction

    virtual function string describe();
      return $sformatf("[%0d, %0d]", start_sample, end_sample);
    endfunction

    virtual function bit carrier_shift(output real spacings);
      spacings = 0.0;
      return 1'b1;
    endfunction
  endclass

  // Carrier offset that moves linearly with time, as a drifting tuner, from
  // a start phase drawn from its own seed
  class cdm_drift_stage extends cdm_chan_stage;
    real          start_offset;
    real          ramp;
    local real    phase;
    local real    nu;
    local longint count;

    // ramp in carrier spacings per baseband sample
    function new(real start_offset, real ramp, int unsigned nu, longint unsigned seed);
      cdm_rng rng = new(seed);
      this.start_offset = start_offset;
      this.ramp = ramp;
      this.nu = real'(nu);
      phase = 2.0 * PI * rng.uniform();
      count = 0;
    endfunction

    function real offset_now();
      return start_offset + ramp * real'(count);
    endfunction

    virtual function void process(ref real re, ref real im);
      real rotated_re = re * $cos(phase) - im * $sin(phase);
      real rotated_im = re * $sin(phase) + im * $cos(phase);
      re = rotated_re;
      im = rotated_im;
      phase += 2.0 * PI * offset_now() / nu;
      if (phase > PI) phase -= 2.0 * PI;
      if (phase < -PI) phase += 2.0 * PI;
      count++;
    endfunction

    virtual function real output_power(real input_power);
      return input_power;
    endfunction

    virtual function string describe();
      return $sformatf("[%.6f, %.3e]", start_offset, ramp);
    endfunction

    virtual function bit carrier_shift(output real spacings);
      spacings = offset_now();
      return 1'b1;
    endfunction
  endclass

  // Rayleigh paths, each a sum of sinusoids with its own maximum Doppler
  // frequency, delay and mean power. No fixed main path is added. Path gain
  // g(n) = sqrt(P/M)·sum over m of cos(w_m·n + a_m) + j·sin(w_m·n + b_m), with
  // w_m = 2·pi·fd·cos(alpha_m)/fs, alpha_m = (2·pi·m - pi + theta)/(4·M) for
  // m = 1 to M, theta uniform in [0, pi/2) once per path and a_m, b_m uniform
  // in [0, 2·pi), all drawn from the stage's seed in that order. Its
  // autocorrelation follows J0(2·pi·fd·tau) (testbench description, 2.2).
  // M is 16 unless the stage is built with another count. A held path keeps
  // a fixed gain from its held_sample on.
  class cdm_rayleigh_stage extends cdm_chan_stage;
    localparam int unsigned OSCILLATORS = 16;
    localparam int unsigned MAX_OSCILLATORS = 32;

    int unsigned       oscillators;
    int unsigned       delays     [$];
    real               powers     [$];
    real               dopplers   [$];
    longint            on_sample  [$];
    longint            off_sample [$];
    longint            held_sample[$];
    real               held_re    [$];
    real               held_im    [$];
    local real         step       [$][MAX_OSCILLATORS];
    local real         start_i    [$][MAX_OSCILLATORS];
    local real         start_q    [$][MAX_OSCILLATORS];
    local real         history_re [];
    local real         history_im [];
    local int unsigned head;
    local real         sample_rate;
    local cdm_rng      rng;
    local longint      count;

    function new(real sample_rate, longint unsigned seed,
                 int unsigned oscillators = OSCILLATORS);
      if (oscillators == 0 || oscillators > MAX_OSCILLATORS)
        $fatal(1, "%0d oscillators per Rayleigh path, 1 to %0d allowed", oscillators,
               MAX_OSCILLATORS);
      this.sample_rate = sample_rate;
      this.oscillators = oscillators;
      rng = new(seed);
      count = 0;
      head = 0;
    endfunction

    function void add(int unsigned delay, real power_db, real doppler_hz);
      real angles[MAX_OSCILLATORS];
      real phases_i[MAX_OSCILLATORS];
      real phases_q[MAX_OSCILLATORS];
      real alpha;
      delays.push_back(delay);
      powers.push_back(10.0 ** (power_db / 10.0));
      dopplers.push_back(doppler_hz);
      on_sample.push_back(0);
      off_sample.push_back(NEVER);
      held_sample.push_back(NEVER);
      held_re.push_back(0.0);
      held_im.push_back(0.0);
      foreach (angles[n]) begin
        angles[n] = 0.0;
        phases_i[n] = 0.0;
        phases_q[n] = 0.0;
      end
      for (int n = 0; n < oscillators; n++) begin
        alpha = (2.0 * PI * (n + 1) - PI + 2.0 * PI * rng.uniform() / 4.0) / (4.0 * oscillators);
        angles[n] = 2.0 * PI * doppler_hz * $cos(alpha) / sample_rate;
        phases_i[n] = 2.0 * PI * rng.uniform();
        phases_q[n] = 2.0 * PI * rng.uniform();
      end
      step.push_back(angles);
      start_i.push_back(phases_i);
      start_q.push_back(phases_q);
      history_re = new[delays.max()[0] + 1];
      history_im = new[delays.max()[0] + 1];
      foreach (history_re[i]) begin
        history_re[i] = 0.0;
        history_im[i] = 0.0;
      end
      head = 0;
    endfunction

    // Switches path `path` on or off at baseband sample `at`
    function void switch_path(int unsigned path, bit on, longint at);
      if (on) begin
        on_sample[path]  = at;
        off_sample[path] = NEVER;
      end else begin
        off_sample[path] = at;
      end
    endfunction

    // Path `path` stops fading at baseband sample `at` and keeps the gain given
    function void hold_path(int unsigned path, longint at, real g_re, real g_im);
      held_sample[path] = at;
      held_re[path] = g_re;
      held_im[path] = g_im;
    endfunction

    // Unit mean power per path before scaling
    function void gain(int unsigned path, longint at, output real g_re, output real g_im);
      g_re = 0.0;
      g_im = 0.0;
      if (at >= held_sample[path]) begin
        g_re = held_re[path];
        g_im = held_im[path];
        return;
      end
      for (int n = 0; n < oscillators; n++) begin
        g_re += $cos(step[path][n] * real'(at) + start_i[path][n]);
        g_im += $sin(step[path][n] * real'(at) + start_q[path][n]);
      end
      g_re = g_re * $sqrt(powers[path] / oscillators);
      g_im = g_im * $sqrt(powers[path] / oscillators);
    endfunction

    virtual function void process(ref real re, ref real im);
      int unsigned size = history_re.size();
      real         out_re = 0.0;
      real         out_im = 0.0;
      real         g_re;
      real         g_im;
      int unsigned slot;
      history_re[head] = re;
      history_im[head] = im;
      foreach (delays[i]) begin
        if (count < on_sample[i] || count >= off_sample[i]) continue;
        slot = (head + size - delays[i]) % size;
        gain(i, count, g_re, g_im);
        out_re += g_re * history_re[slot] - g_im * history_im[slot];
        out_im += g_re * history_im[slot] + g_im * history_re[slot];
      end
      head = (head + 1) % size;
      count++;
      re = out_re;
      im = out_im;
    endfunction

    virtual function real output_power(real input_power);
      real total = 0.0;
      foreach (powers[i]) if (on_sample[i] <= 0 && off_sample[i] > 0) total += powers[i];
      return input_power * total;
    endfunction

    virtual function string describe();
      string text = "[";
      foreach (delays[i]) begin
        text = {
          text,
          $sformatf("%s[%0d, %.6f, %.3f]", (i == 0) ? "" : ", ", delays[i], powers[i], dopplers[i])
        };
      end
      return {text, "]"};
    endfunction

    // The Doppler spread of each path is centred on the carrier
    virtual function bit carrier_shift(output real spacings);
      spacings = 0.0;
      return 1'b1;
    endfunction
  endclass

  // Oscillator phase noise as a Wiener process of the given two-sided
  // linewidth in Hz, from its own seed
  class cdm_phase_noise_stage extends cdm_chan_stage;
    real          linewidth_hz;
    local real    sigma;
    local real    phase;
    local cdm_rng rng;

    function new(real linewidth_hz, real sample_rate, longint unsigned seed);
      this.linewidth_hz = linewidth_hz;
      sigma = $sqrt(2.0 * PI * linewidth_hz / sample_rate);
      phase = 0.0;
      rng = new(seed);
    endfunction

    virtual function void process(ref real re, ref real im);
      real rotated_re = re * $cos(phase) - im * $sin(phase);
      real rotated_im = re * $sin(phase) + im * $cos(phase);
      re = rotated_re;
      im = rotated_im;
      phase += sigma * rng.gauss();
    endfunction

    virtual function real output_power(real input_power);
      return input_power;
    endfunction

    virtual function string describe();
      return $sformatf("%.3f", linewidth_hz);
    endfunction

    // A Wiener phase has no mean frequency
    virtual function bit carrier_shift(output real spacings);
      spacings = 0.0;
      return 1'b1;
    endfunction
  endclass

  // White noise at C/N against the mean cell power on each FFT bin
  class cdm_awgn_stage extends cdm_chan_stage;
    real          cn_db;
    real          variance;
    local cdm_rng rng;
    local real    sigma;

    local real cell_power;

    function new(real cn_db, real cell_power, longint unsigned seed);
      this.cell_power = cell_power;
      rng = new(seed);
      set_cn(cn_db);
    endfunction

    // A level change in mid-run keeps the noise sequence
    function void set_cn(real cn_db);
      this.cn_db = cn_db;
      variance = cell_power / (10.0 ** (cn_db / 10.0));
      sigma = $sqrt(variance / 2.0);
    endfunction

    virtual function void process(ref real re, ref real im);
      re += sigma * rng.gauss();
      im += sigma * rng.gauss();
    endfunction

    virtual function real output_power(real input_power);
      return input_power + variance;
    endfunction

    virtual function string describe();
      return $sformatf("%.3f", cn_db);
    endfunction

    virtual function bit carrier_shift(output real spacings);
      spacings = 0.0;
      return 1'b1;
    endfunction
  endclass

  // ===========================================================================
  // Channel
  // ===========================================================================
  class cdm_channel;
    cdm_ofdm_tx              source;
    cdm_chan_stage           stages    [$];
    cdm_echo_stage           echoes;
    cdm_carrier_offset_stage carrier;
    cdm_awgn_stage           noise;
    longint unsigned         noise_seed     = 1;
    longint                  samples;
    real                     tuner_offset   = 0.0;

    function new(cdm_ofdm_tx source);
      this.source = source;
      samples = 0;
    endfunction

    // Stages run in the order they are added
    function void add_echo(int unsigned delay, real amplitude, real phase_deg);
      if (echoes == null) begin
        echoes = new();
        stages.push_back(echoes);
      end
      echoes.add(delay, amplitude, phase_deg);
    endfunction

    function void add_carrier_offset(real offset);
      carrier = new(offset, source.config_h.nu());
      stages.push_back(carrier);
    endfunction

    // Echo `path` on or off from the start of transmitted symbol `symbol`
    function void switch_echo(int unsigned path, bit on, int unsigned symbol);
      echoes.switch_path(path, on, longint'(symbol) * longint'(source.symbol_samples()));
    endfunction

    cdm_fade_stage           fade;

    // Fade over whole symbols from symbol `first`, counted from the first sent
    function void add_fade(int unsigned first, int unsigned symbols);
      longint period = longint'(source.symbol_samples());
      fade = new(first * period, (first + symbols) * period);
      stages.push_back(fade);
    endfunction

    // Flat fade of depth_db over whole symbols. Added before the noise, it
    // lowers C/N by the depth while it lasts.
    function void add_flat_fade(int unsigned first, int unsigned symbols, real depth_db);
      longint period = longint'(source.symbol_samples());
      fade = new(first * period, (first + symbols) * period, 10.0 ** (-depth_db / 20.0));
      stages.push_back(fade);
    endfunction

    // Moves a flat fade already added to start at symbol `first`
    function void move_fade(int unsigned first, int unsigned symbols);
      longint period = longint'(source.symbol_samples());
      fade.start_sample = first * period;
      fade.end_sample = (first + symbols) * period;
    endfunction

    // -------------------------------------------------------------------------
    // Removed symbol
    // -------------------------------------------------------------------------
    // The samples of one whole transmitted symbol are taken from the
    // transmitter and thrown away before the first stage, so the ADC stream
    // lacks exactly one symbol period and nothing else changes.
    longint                  sent           = 0;
    longint                  remove_at      = NEVER;
    longint                  remove_length  = 0;

    function void remove_symbol(int unsigned symbol);
      remove_length = longint'(source.symbol_samples());
      remove_at = longint'(symbol) * remove_length;
    endfunction

    // -------------------------------------------------------------------------
    // Output record
    // -------------------------------------------------------------------------
    // The last record_size channel outputs, for a monitor that places the
    // FFT window by its content
    int unsigned             record_size    = 0;
    local real               record_re[];
    local real               record_im[];

    function void record_output(int unsigned size);
      record_size = size;
      record_re = new[size];
      record_im = new[size];
    endfunction

    // Output sample `index`, counted from the first, if still held
    function bit recorded(longint index, output real re, output real im);
      re = 0.0;
      im = 0.0;
      if (record_size == 0 || index < 0 || index >= samples ||
          index < samples - longint'(record_size)) begin
        return 1'b0;
      end
      re = record_re[index%record_size];
      im = record_im[index%record_size];
      return 1'b1;
    endfunction

    cdm_drift_stage          drift;
    cdm_rayleigh_stage       rayleigh;
    cdm_phase_noise_stage    phase_noise;

    function real sample_rate();
      return BASEBAND_RATE_MHZ * 1.0e6 * bandwidth_mhz(source.config_h.bandwidth) / 8.0;
    endfunction

    // Offset in spacings at the start, ramp in spacings per symbol
    function void add_drift(real start_offset, real ramp_per_symbol, longint unsigned seed);
      drift = new(start_offset, ramp_per_symbol / source.symbol_samples(), source.config_h.nu(),
                  seed);
      stages.push_back(drift);
    endfunction

    // The first path sets the stage's seed and its sinusoids per path
    function void add_rayleigh(int unsigned delay, real power_db, real doppler_hz,
                               longint unsigned seed,
                               int unsigned oscillators = cdm_rayleigh_stage::OSCILLATORS);
      if (rayleigh == null) begin
        rayleigh = new(sample_rate(), seed, oscillators);
        stages.push_back(rayleigh);
      end
      rayleigh.add(delay, power_db, doppler_hz);
    endfunction

    // Rayleigh path `path` static at gain g from the start of transmitted symbol `symbol`
    function void hold_rayleigh(int unsigned path, int unsigned symbol, real g_re, real g_im);
      rayleigh.hold_path(path, longint'(symbol) * longint'(source.symbol_samples()), g_re, g_im);
    endfunction

    cdm_fractional_echo_stage fractional;

    function void add_fractional_echo(real delay, real amplitude, real phase_rad);
      if (fractional == null) begin
        fractional = new();
        stages.push_back(fractional);
      end
      fractional.add(delay, amplitude, phase_rad);
    endfunction

    // Rayleigh path `path` on or off from the start of transmitted symbol `symbol`
    function void switch_rayleigh(int unsigned path, bit on, int unsigned symbol);
      rayleigh.switch_path(path, on, longint'(symbol) * longint'(source.symbol_samples()));
    endfunction

    // Largest maximum Doppler frequency of the Rayleigh paths present now, 0
    // on a static channel
    function real declared_doppler_hz();
      real largest = 0.0;
      if (rayleigh == null) return 0.0;
      foreach (rayleigh.dopplers[i]) begin
        if (samples < rayleigh.on_sample[i] || samples >= rayleigh.off_sample[i]) continue;
        if (samples >= rayleigh.held_sample[i]) continue;
        if (rayleigh.dopplers[i] > largest) largest = rayleigh.dopplers[i];
      end
      return largest;
    endfunction

    function void add_phase_noise(real linewidth_hz, longint unsigned seed);
      phase_noise = new(linewidth_hz, sample_rate(), seed);
      stages.push_back(phase_noise);
    endfunction

    // Sum of the stages' declared offsets and the tuner's, 0 when a stage
    // declares none
    function bit declared_offset(output real spacings);
      real part;
      spacings = tuner_offset;
      foreach (stages[i]) begin
        if (!stages[i].carrier_shift(part)) return 1'b0;
        spacings += part;
      end
      return 1'b1;
    endfunction

    // True carrier offset in spacings at the present sample
    function real carrier_offset_now();
      real total = tuner_offset;
      if (carrier != null) total += carrier.offset;
      if (drift != null) total += drift.offset_now();
      return total;
    endfunction

    function void add_noise(real cn_db, longint unsigned seed);
      noise_seed = seed;
      noise = new(cn_db, source.mean_cell_power, seed);
      stages.push_back(noise);
    endfunction

    function real output_power();
      cdm_tx_config config_h = source.config_h;
      real power = source.mean_cell_power * config_h.carriers() / config_h.nu();
      foreach (stages[i]) power = stages[i].output_power(power);
      return power;
    endfunction

    function void next_sample(output real re, output real im);
      if (sent == remove_at) begin
        for (longint i = 0; i < remove_length; i++) source.next_sample(re, im);
        sent += remove_length;
      end
      source.next_sample(re, im);
      sent++;
      foreach (stages[i]) stages[i].process(re, im);
      if (record_size != 0) begin
        record_re[samples%record_size] = re;
        record_im[samples%record_size] = im;
      end
      samples++;
    endfunction
  endclass

  // ===========================================================================
  // Baseband to real IF at a quarter of the ADC rate
  // ===========================================================================
  // Samples the baseband signal at ADC instants through a Kaiser-windowed
  // sinc read from a fine table, so every bandwidth and a sampling offset use
  // one path. The filter is centred on the output instant, which keeps the
  // capture aligned with the baseband timeline for the reference model.
  class cdm_if_converter;
    localparam int unsigned HALF_TAPS = 32;
    localparam int unsigned TABLE_STEP = 512;
    localparam real KAISER_BETA = 9.0;

    cdm_channel   channel;
    real          sampling_offset_ppm;
    bit           tuner_oscillator;
    real          start_time;
    local real    step;
    local real    kernel              [];
    local real    input_re            [$ ];
    local real    input_im            [$ ];
    local longint input_base;
    local longint input_count;
    longint       output_count;

    // The first ADC instant lies start_time baseband samples after the first
    // channel output
    function new(cdm_channel channel, real sampling_offset_ppm = 0.0, bit tuner_oscillator = 1'b0,
                 real start_time = 0.0);
      bandwidth_e bandwidth = channel.source.config_h.bandwidth;
      this.channel = channel;
      this.sampling_offset_ppm = sampling_offset_ppm;
      this.tuner_oscillator = tuner_oscillator;
      this.start_time = start_time;
      step = BASEBAND_RATE_MHZ * bandwidth_mhz(bandwidth) / 8.0 / ADC_RATE_MHZ *
          (1.0 + sampling_offset_ppm * 1.0e-6);
      build_kernel();

      // Zero baseband before the first sample
      input_base  = -longint'(HALF_TAPS);
      input_count = 0;
      for (int i = 0; i < HALF_TAPS; i++) begin
        input_re.push_back(0.0);
        input_im.push_back(0.0);
      end
      output_count = 0;
    endfunction

    local function real bessel_i0(real x);
      real sum = 1.0;
      real term = 1.0;
      for (int k = 1; k < 40; k++) begin
        term = term * (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
      end
      return sum;
    endfunction

    local function void build_kernel();
      int unsigned size = 2 * HALF_TAPS * TABLE_STEP + 2;
      real         t;
      real         ratio;
      real         sinc;
      kernel = new[size];
      foreach (kernel[i]) begin
        t = real'(i) / TABLE_STEP - HALF_TAPS;
        ratio = t / HALF_TAPS;
        if (ratio * ratio >= 1.0) begin
          kernel[i] = 0.0;
        end else begin
          sinc = (t == 0.0) ? 1.0 : $sin(PI * t) / (PI * t);
          kernel[i] = sinc * bessel_i0(KAISER_BETA * $sqrt(1.0 - ratio * ratio)) /
              bessel_i0(KAISER_BETA);
        end
      end
    endfunction

    local function real kernel_at(real t);
      real position = (t + HALF_TAPS) * TABLE_STEP;
      int  index;
      real fraction;
      if (position <= 0.0 || position >= kernel.size() - 1) return 0.0;
      index = int'($floor(position));
      fraction = position - index;
      return kernel[index] + fraction * (kernel[index+1] - kernel[index]);
    endfunction

    // With its own oscillator the tuner holds the IF at a quarter of the
    // nominal ADC rate, so an ADC clock off by s ppm sees the carrier
    // s·10^-6·f_IF away, in spacings of the nominal baseband rate
    function real tuner_offset();
      bandwidth_e bandwidth = channel.source.config_h.bandwidth;
      if (!tuner_oscillator) return 0.0;
      return sampling_offset_ppm * 1.0e-6 * real'(channel.source.config_h.nu()) * ADC_RATE_MHZ /
          (4.0 * BASEBAND_RATE_MHZ * bandwidth_mhz(bandwidth) / 8.0);
    endfunction

    // Baseband time of the next ADC sample, in baseband samples
    function real baseband_time();
      return start_time + real'(output_count) * step;
    endfunction

    // Next real IF sample, at unit scale
    function real next_sample();
      real    tau = baseband_time();
      longint last = longint'($floor(tau)) + 64'(HALF_TAPS);
      longint first = longint'($floor(tau)) - 64'(HALF_TAPS) + 1;
      real    sample_re;
      real    sample_im;
      real    sum = 0.0;
      real    sum_im = 0.0;
      real    angle;
      bit     use_imag = output_count[0];
      bit     negate = output_count[1] ^ output_count[0];

      while (input_base + 64'(input_re.size()) <= last) begin
        channel.next_sample(sample_re, sample_im);
        input_re.push_back(sample_re);
        input_im.push_back(sample_im);
        input_count++;
      end
      while (input_base < first) begin
        void'(input_re.pop_front());
        void'(input_im.pop_front());
        input_base++;
      end

      // The tuner's IF phase runs on against the ADC's quarter-rate phase
      // by (pi/2)·n·s·10^-6
      if (tuner_oscillator) begin
        for (longint i = first; i <= last; i++) begin
          sum += kernel_at(tau - i) * input_re[i-input_base];
          sum_im += kernel_at(tau - i) * input_im[i-input_base];
        end
        angle = PI / 2.0 * real'(output_count) * sampling_offset_ppm * 1.0e-6;
        angle = angle - 2.0 * PI * $floor(angle / (2.0 * PI));
        sample_re = sum * $cos(angle) - sum_im * $sin(angle);
        sample_im = sum * $sin(angle) + sum_im * $cos(angle);
        sum = use_imag ? sample_im : sample_re;
        output_count++;
        return negate ? -sum : sum;
      end

      // Re of u * j^n takes Re, -Im, -Re, Im in turn
      for (longint i = first; i <= last; i++) begin
        sum += kernel_at(tau - i) * (use_imag ? input_im[i-input_base] : input_re[i-input_base]);
      end
      output_count++;
      return negate ? -sum : sum;
    endfunction
  endclass

  // ===========================================================================
  // Tuner and ADC
  // ===========================================================================
  class cdm_adc;
    real         rms_target      = 400.0;  // ADC codes at the centre gain word
    real         gain_db_per_lsb = 1.0 / 16.0;
    int unsigned gain_centre     = 'h800;
    real         dc_offset       = 0.0;
    int unsigned clip_count;
    local real   unit_scale;

    // Scale so that the IF reaches rms_target at the centre gain word
    function void set_input_power(real complex_power);
      unit_scale = rms_target / $sqrt(complex_power / 2.0);
      clip_count = 0;
    endfunction

    function real tuner_gain(logic [AGC_GAIN_W-1:0] gain_word);
      real gain_db = (real'(gain_word) - real'(gain_centre)) * gain_db_per_lsb;
      return 10.0 ** (gain_db / 20.0);
    endfunction

    function int convert(real value, logic [AGC_GAIN_W-1:0] gain_word);
      real level = value * unit_scale * tuner_gain(gain_word) + dc_offset;
      int  code;
      if (level >= ADC_MAX) begin
        clip_count++;
        return ADC_MAX;
      end
      if (level <= ADC_MIN) begin
        clip_count++;
        return ADC_MIN;
      end
      code = int'($floor(level + 0.5));
      return code;
    endfunction
  endclass

  // ===========================================================================
  // ADC capture for the reference model
  // ===========================================================================
  class cdm_capture;
    string    prefix;
    local int handle;
    longint   count;

    function new(string prefix);
      this.prefix = prefix;
      handle = $fopen({prefix, ".bin"}, "wb");
      if (handle == 0) $fatal(1, "cannot open %s.bin", prefix);
      count = 0;
    endfunction

    // int16, little-endian
    function void write(int code);
      logic [15:0] word = code[15:0];
      $fwrite(handle, "%c%c", word[7:0], word[15:8]);
      count++;
    endfunction

    function void close(string sidecar);
      int json;
      $fclose(handle);
      json = $fopen({prefix, ".json"}, "w");
      if (json == 0) $fatal(1, "cannot open %s.json", prefix);
      $fwrite(json, "%s\n", sidecar);
      $fclose(json);
    endfunction
  endclass

  // ===========================================================================
  // Transmitter, channel, IF and ADC in one source
  // ===========================================================================
  class cdm_adc_source;
    cdm_tx_config    config_h;
    cdm_ofdm_tx      tx;
    cdm_channel      channel;
    cdm_if_converter converter;
    cdm_adc          adc;
    cdm_capture      capture;
    real             sampling_offset_ppm = 0.0;
    bit              tuner_oscillator    = 1'b0;
    real             lead_time           = 0.0;
    longint          samples;

    function new(cdm_tx_config config_h);
      this.config_h = config_h;
      tx = new(config_h);
      channel = new(tx);
      adc = new();
      samples = 0;
    endfunction

    // Call after the channel is set up and before the first sample
    function void start(string capture_prefix = "");
      converter = new(channel, sampling_offset_ppm, tuner_oscillator, lead_time);
      channel.tuner_offset = converter.tuner_offset();
      adc.set_input_power(channel.output_power());
      if (capture_prefix != "") capture = new(capture_prefix);
    endfunction

    function int next_sample(logic [AGC_GAIN_W-1:0] gain_word);
      int code = adc.convert(converter.next_sample(), gain_word);
      if (capture != null) capture.write(code);
      samples++;
      return code;
    endfunction

    function longint samples_per_symbols(int unsigned symbols);
      real adc_per_baseband = ADC_RATE_MHZ / (BASEBAND_RATE_MHZ * bandwidth_mhz(
          config_h.bandwidth
      ) / 8.0);
      return longint'($ceil(
          symbols * tx.symbol_samples() * adc_per_baseband / (1.0 + sampling_offset_ppm * 1.0e-6)
      ));
    endfunction

    function int unsigned whole_symbols();
      return int'($floor(converter.baseband_time() / tx.symbol_samples()));
    endfunction

    function string sidecar();
      string cn_db = (channel.noise == null) ? "null" : $sformatf("%.6f", channel.noise.cn_db);
      string echoes = (channel.echoes != null) ? channel.echoes.describe() :
          ((channel.fractional != null) ? channel.fractional.describe() : "[]");
      string offset = (channel.carrier == null) ? "0.0" : channel.carrier.describe();
      return $sformatf(
          {
            "{\"mode\": \"%s\", \"guard\": \"%s\", \"bandwidth\": %0d, ",
            "\"constellation\": \"%s\", \"rate\": \"%s\", \"tables_dir\": \"%s\", ",
            "\"payload_seed\": %0d, \"pilot_seed\": %0d, \"dispersal_seed\": %0d, ",
            "\"tps_sync\": %0d, \"tps_first_frame\": %0d, \"symbols\": %0d, ",
            "\"noise_seed\": %0d, ",
            "\"cn_db\": %s, \"lead_samples\": %0d, \"first_symbol\": 0, ",
            "\"echoes\": %s, \"carrier_offset\": %s, ",
            "\"sampling_offset_ppm\": %.3f, \"tuner_offset\": %.6f, ",
            "\"dc_offset\": %.3f, \"track\": %s, ",
            "\"adc_rms\": %.3f, \"samples\": %0d}"
          },
          mode_name(
              config_h.mode
          ),
          guard_name(
              config_h.guard
          ),
          bandwidth_mhz(
              config_h.bandwidth
          ),
          constellation_name(
              config_h.constellation
          ),
          rate_name(
              config_h.rate
          ),
          config_h.tables_dir,
          config_h.payload_seed,
          config_h.pilot_seed,
          config_h.dispersal_seed,
          config_h.tps_sync,
          config_h.tps_first_frame,
          whole_symbols(),
          channel.noise_seed,
          cn_db,
          -longint'(config_h.skip_samples) - longint'($floor(lead_time + 0.5)),
          echoes,
          offset,
          sampling_offset_ppm,
          channel.tuner_offset,
          adc.dc_offset,
          (sampling_offset_ppm != 0.0 || channel.drift != null) ? "true" : "false",
          adc.rms_target,
          samples
      );
    endfunction

    function void finish();
      if (capture != null) capture.close(sidecar());
    endfunction

    // Transmitted packets, one line of 376 hex digits each
    function void write_packets(string path);
      int handle = $fopen(path, "w");
      if (handle == 0) $fatal(1, "cannot open %s", path);
      foreach (tx.packets[i]) $fwrite(handle, "%0376h\n", tx.packets[i]);
      $fclose(handle);
    endfunction
  endclass

endpackage
