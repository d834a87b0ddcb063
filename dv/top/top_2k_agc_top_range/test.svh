// =============================================================================
// test.svh : tuner AGC at the top of its range with no signal
// =============================================================================

// The ADC delivers 0 throughout, so every window reads adc_power 4095 and the
// integrator is driven up until it stops at 4095.99. A soft reset loads
// AGC_INIT, once at the loop settings of reset and once at a loop gain of 2^0.
// Every o_agc_update is checked against the integrator of the front-end
// datasheet (section 4.7), stepped window by window in the testbench.
class top_2k_agc_top_range extends cdm_top_test;
  localparam int unsigned GAIN_INIT = 'hF00;
  localparam int unsigned FAST_SHIFT = 0;
  localparam int unsigned SLOW_WINDOWS = 256;
  localparam int unsigned FAST_WINDOWS = 64;
  localparam int unsigned FRACTION_BITS = 16;
  localparam longint GAIN_MAX = (64'sd4096 << FRACTION_BITS) - 1;
  localparam int POWER_MAX = 4095;
  localparam int unsigned LATENCY_CLOCKS = 11;
  localparam int unsigned LOAD_CLOCKS = 4;
  localparam int unsigned TIMEOUT_MAX = 'hFFFF;
  localparam int unsigned NO_SIGNAL_SYMBOLS = 1_000_000;

  local cdm_top_env  env;
  local int unsigned errors;
  local longint      clock;
  local longint      update_clocks [$];
  local int unsigned update_words  [$];
  local real         square_sum;
  local longint      sample_count;

  function new();
    super.new("top_2k_agc_top_range");
    watchdog_cycles = 64'd12_000_000;
    errors = 0;
    clock = 0;
    square_sum = 0.0;
    sample_count = 0;
  endfunction

  local function void fail(string message);
    $error("%s: %s", name, message);
    errors++;
  endfunction

  // Updates, stray word changes and the ADC words, every clock
  local task automatic watch_pins();
    logic [AGC_GAIN_W-1:0] previous = 'x;
    int                    sample;
    forever begin
      @(posedge pins.clk);
      clock++;
      if (pins.rst_n !== 1'b1) continue;
      if (pins.agc_update === 1'b1) begin
        update_clocks.push_back(clock);
        update_words.push_back(int'(pins.agc_gain));
        if (pins.agc_gain === previous) begin
          fail($sformatf("o_agc_update with o_agc_gain unchanged at 0x%03h", pins.agc_gain));
        end
      end else if (!$isunknown(previous) && pins.agc_gain !== previous) begin
        fail($sformatf("o_agc_gain 0x%03h to 0x%03h without o_agc_update", previous,
                       pins.agc_gain));
      end
      previous = pins.agc_gain;
      if (pins.adc_valid === 1'b1) begin
        sample = int'($signed(pins.adc_data));
        square_sum += real'(sample) * real'(sample);
        sample_count++;
      end
    end
  endtask

  // adc_power of a window, 1/16 dB below full scale
  local function int adc_power(real mean_square);
    real value;
    if (mean_square <= 0.0) return POWER_MAX;
    value = 160.0 * $log10(real'(64'd1 << 22) / mean_square);
    if (value < 0.0) return 0;
    if (value > real'(POWER_MAX)) return POWER_MAX;
    return int'($floor(value + 0.5));
  endfunction

  // Integrator from a load of init, one error per window, clamped to 0 to
  // 4095.99. Gives the window of each change of the integer part and its word.
  local function void integrate(int unsigned init, int error, int unsigned shift,
                                int unsigned windows, ref int unsigned at_window[$],
                                ref int unsigned words[$]);
    longint      gain = longint'(init) << FRACTION_BITS;
    int unsigned word = init;
    for (int unsigned window = 1; window <= windows; window++) begin
      gain += longint'(error) * (64'sd1 << (FRACTION_BITS - shift));
      if (gain < 0) gain = 0;
      if (gain > GAIN_MAX) gain = GAIN_MAX;
      if (int'(gain >>> FRACTION_BITS) != int'(word)) begin
        word = int'(gain >>> FRACTION_BITS);
        at_window.push_back(window);
        words.push_back(word);
      end
    end
  endfunction

  // The first 12 words of a list and its length
  local function string word_list(int unsigned words[$]);
    localparam int unsigned SHOWN = 12;
    string text = "";
    foreach (words[i]) if (i < SHOWN) text = {text, $sformatf(" 0x%03h", words[i])};
    if (words.size() > SHOWN) text = {text, $sformatf(" ... (%0d in all)", words.size())};
    return (text == "") ? " none" : text;
  endfunction

  // Soft reset that loads AGC_INIT, with AGC_CFG written while it is held.
  // Checks every update from the load on against the integrator.
  local task automatic load_and_climb(string label, logic [31:0] agc_cfg, int unsigned windows);
    int unsigned           shift;
    int unsigned           target;
    int unsigned           window_log2;
    longint                window_clocks;
    longint                load_clock;
    longint                start_clock;
    int unsigned           first_update;
    int unsigned           expected_windows[$];
    int unsigned           expected_words  [$];
    int unsigned           seen_words      [$];
    logic [AGC_GAIN_W-1:0] word_before;
    int                    power;
    int                    error;
    int unsigned           index;
    longint                due;

    word_before = pins.agc_gain;
    first_update = update_words.size();
    env.apb.write(CTRL, CTRL_ACQ_ENABLE_MASK | CTRL_SOFT_RESET_MASK);
    load_clock = clock;
    if (env.apb.programmed(AGC_CFG, AGC_CFG_RESET) != agc_cfg) env.apb.write(AGC_CFG, agc_cfg);
    env.apb.read_expect(AGC_CFG, agc_cfg);
    env.apb.read_expect(AGC_INIT, GAIN_INIT, AGC_INIT_AGC_GAIN_INIT_MASK);
    env.apb.write(CTRL, CTRL_ACQ_ENABLE_MASK);
    start_clock = clock;
    square_sum = 0.0;
    sample_count = 0;

    shift = agc_cfg[AGC_CFG_AGC_GAIN_SHIFT_SHIFT+:4];
    target = agc_cfg[AGC_CFG_AGC_TARGET_SHIFT+:12];
    window_log2 = agc_cfg[AGC_CFG_AGC_WINDOW_LOG2_SHIFT+:4];
    window_clocks = longint'(ADC_PERIOD) << window_log2;
    repeat (longint'(windows) * window_clocks + LATENCY_CLOCKS + 4 * ADC_PERIOD) begin
      @(posedge pins.clk);
    end

    // Expected words from the ADC words seen
    power = adc_power((sample_count == 0) ? 0.0 : square_sum / real'(sample_count));
    error = power - int'(target);
    if (square_sum != 0.0) fail($sformatf("%s: ADC words not all 0", label));
    if (sample_count == 0) fail($sformatf("%s: no ADC sample", label));
    integrate(GAIN_INIT, error, shift, windows, expected_windows, expected_words);

    // Load at the soft reset, with a pulse only when the word changes
    index = first_update;
    if (word_before !== AGC_GAIN_W'(GAIN_INIT)) begin
      if (index >= update_words.size() || update_clocks[index] > load_clock + 1 + LOAD_CLOCKS) begin
        fail($sformatf("%s: no update to 0x%03h within %0d clocks of the soft reset", label,
                       GAIN_INIT, LOAD_CLOCKS));
      end else begin
        if (update_words[index] != GAIN_INIT) begin
          fail($sformatf("%s: soft reset gave 0x%03h, expected AGC_INIT 0x%03h", label,
                         update_words[index], GAIN_INIT));
        end
        index++;
      end
    end

    // Every later update against the integrator, by word and window
    for (int unsigned i = index; i < update_words.size(); i++) seen_words.push_back(update_words[i]);
    $display("%s: %s, gain shift %0d, target %0d, adc_power %0d, e %0d, o_agc_gain from 0x%03h:%s",
             name, label, shift, target, power, error, word_before,
             word_list(update_words[first_update:$]));
    $display("METRIC %s %s expected%s seen%s windows %0d", name, label, word_list(expected_words),
             word_list(seen_words), windows);
    foreach (expected_words[i]) begin
      if (i >= seen_words.size()) begin
        fail($sformatf("%s: update %0d missing, expected 0x%03h after window %0d", label, i + 1,
                       expected_words[i], expected_windows[i]));
        continue;
      end
      if (seen_words[i] != expected_words[i]) begin
        fail($sformatf("%s: update %0d gave 0x%03h, expected 0x%03h after window %0d", label,
                       i + 1, seen_words[i], expected_words[i], expected_windows[i]));
      end
      due = start_clock + longint'(expected_windows[i]) * window_clocks + LATENCY_CLOCKS;
      if (update_clocks[index+i] < due - 3 * ADC_PERIOD ||
          update_clocks[index+i] > due + 3 * ADC_PERIOD) begin
        fail($sformatf("%s: update %0d %0d clocks after the soft reset, expected about %0d",
                       label, i + 1, update_clocks[index+i] - start_clock, due - start_clock));
      end
    end
    if (seen_words.size() > expected_words.size()) begin
      fail($sformatf("%s: %0d updates where the integrator gives %0d, ending at 0x%03h",
                     label, seen_words.size(), expected_words.size(),
                     expected_words.size() ? expected_words[$] : GAIN_INIT));
    end
  endtask

  task body();
    logic [31:0] agc_cfg;
    int unsigned total;

    env = new_env();
    env.build();
    env.source.channel.add_fade(0, NO_SIGNAL_SYMBOLS);

    // AGC timeout at its largest so that no restart reloads the gain
    env.firmware.add_write(TO_AGC, TIMEOUT_MAX);
    env.firmware.add_write(AGC_INIT, GAIN_INIT);
    env.start();
    fork
      watch_pins();
    join_none

    agc_cfg = AGC_CFG_RESET;
    load_and_climb("reset loop settings", agc_cfg, SLOW_WINDOWS);
    agc_cfg[AGC_CFG_AGC_GAIN_SHIFT_SHIFT+:4] = 4'(FAST_SHIFT);
    load_and_climb("loop gain 2^0", agc_cfg, FAST_WINDOWS);

    total = errors + env.errors + env.apb.errors + env.firmware.errors + env.sink.errors +
        env.scoreboard.errors + assertion_failures;
    if (total == 0) $display("TEST PASSED");
    else $error("%s: %0d failures", name, total);
    $finish;
  endtask
endclass
