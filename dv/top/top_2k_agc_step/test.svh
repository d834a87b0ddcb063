// =============================================================================
// test.svh : received level step in mid-symbol while locked
// =============================================================================

// The level falls by 6 dB in the middle of transmitted symbol S and comes
// back in the middle of a later one. The tuner word must follow each step to
// within twice its lock band, packets may be flagged but never wrong or
// missing, and the MER of every symbol from S+8 to S+23 must lie within 1 dB
// of the mean over S-11 to S-4. The rule holds for MER_SYMBOL and for the
// monitor's MER of the same symbols. The reference ends at S-4 because time
// interpolation takes pilots from up to three symbols ahead, so the estimates
// of S-3 to S-1 already hold pilots taken after the step. The channel has 30 dB C/N so that the
// MER is set by the noise and not by the level-dependent ADC floor.
class top_2k_agc_step extends cdm_mode_test;
  localparam int LEVEL_STEP = -96;
  localparam int unsigned STEP_PACKETS = 24;
  localparam int unsigned STEP_SYMBOLS = 40;
  localparam int GAIN_TOLERANCE = 2 * 16;
  localparam real CN_DB = 30.0;
  localparam int unsigned BEFORE_SYMBOLS = 8;
  localparam int unsigned LOOKAHEAD_SYMBOLS = 3;
  localparam int unsigned RETURN_SYMBOLS = 8;
  localparam int unsigned AFTER_SYMBOLS = 16;
  localparam real MER_TOLERANCE_DB = 1.0;
  localparam int unsigned READS_PER_SYMBOL = 8;

  local real readout[int unsigned];

  function new();
    super.new("top_2k_agc_step");
    extra_symbols = 2 * STEP_SYMBOLS;
  endfunction

  virtual function void add_channel();
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
  endfunction

  // MER_SYMBOL by transmitted symbol. A new value is given to the last
  // symbol that the monitor has measured when it is read.
  local task watch_readout();
    logic [31:0] value;
    logic [31:0] previous = '0;
    int unsigned symbol;
    forever begin
      repeat (env.symbol_clocks() / READS_PER_SYMBOL) @(posedge env.pins.clk);
      env.firmware.read_register(MER_SYMBOL, value);
      if (value[MER_SYMBOL_VALID_SHIFT] && value != previous && mer_monitor_h != null &&
          mer_monitor_h.measured() > 0) begin
        symbol = mer_monitor_h.sent_symbol[mer_monitor_h.measured()-1];
        readout[symbol] = real'($signed(value[MER_SYMBOL_DB_SHIFT+:16])) / 256.0;
      end
      previous = value;
    end
  endtask

  local function real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Monitor MER of one transmitted symbol, unset when it was not measured
  // or when every cell was erased
  local function bit monitor_mer(int unsigned symbol, output real mer);
    mer = 0.0;
    foreach (mer_monitor_h.sent_symbol[i]) begin
      if (mer_monitor_h.sent_symbol[i] == symbol && mer_monitor_h.signal_power[i] > 0.0) begin
        mer = mer_monitor_h.mer_db(i, i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  local task automatic mer_return(int unsigned step_symbol, string label);
    real         limit = env.symbols_now() + 2 * STEP_SYMBOLS;
    int unsigned last = step_symbol + RETURN_SYMBOLS + AFTER_SYMBOLS - 1;
    real         mer;
    real         level[2];
    real         worst[2];
    int unsigned count[2];
    int unsigned erased = 0;
    string       source[2] = '{"MER_SYMBOL", "monitor"};
    string       series;

    while ((mer_monitor_h.measured() == 0 ||
            mer_monitor_h.sent_symbol[mer_monitor_h.measured()-1] <= last + 1) &&
           env.symbols_now() < limit) begin
      repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
    end

    // Level before the step
    level = '{0.0, 0.0};
    count = '{0, 0};
    for (int unsigned s = step_symbol - LOOKAHEAD_SYMBOLS - BEFORE_SYMBOLS;
         s < step_symbol - LOOKAHEAD_SYMBOLS; s++) begin
      if (readout.exists(s)) begin
        level[0] += readout[s];
        count[0]++;
      end
      if (monitor_mer(s, mer)) begin
        level[1] += mer;
        count[1]++;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (count[i] != BEFORE_SYMBOLS) begin
        env.fail($sformatf("%s: %0d of %0d symbols before the %s step measured", source[i],
                           count[i], BEFORE_SYMBOLS, label));
        return;
      end
      level[i] /= BEFORE_SYMBOLS;
    end

    // Every symbol from S+8 on within the tolerance
    worst = '{0.0, 0.0};
    count = '{0, 0};
    for (int unsigned s = step_symbol + RETURN_SYMBOLS; s <= last; s++) begin
      if (!monitor_mer(s, mer)) begin
        erased++;
        continue;
      end
      count[1]++;
      if (magnitude(mer - level[1]) > magnitude(worst[1])) worst[1] = mer - level[1];
      if (!readout.exists(s)) continue;
      count[0]++;
      if (magnitude(readout[s] - level[0]) > magnitude(worst[0])) worst[0] = readout[s] - level[0];
    end
    series = "";
    for (int unsigned s = step_symbol - LOOKAHEAD_SYMBOLS - BEFORE_SYMBOLS; s <= last; s++) begin
      series = {series, $sformatf(" %0d:%s/%s", s,
                                  readout.exists(s) ? $sformatf("%.2f", readout[s]) : "-",
                                  monitor_mer(s, mer) ? $sformatf("%.2f", mer) : "-")};
    end
    $display("%s: MER_SYMBOL/monitor by symbol around the %s step:%s", name, label, series);
    $display("METRIC %s mer_return %s step_symbol %0d readout_before %.2f worst_after %.2f monitor_before %.2f worst_after %.2f symbols %0d/%0d not_measured %0d",
             name, label, step_symbol, level[0], worst[0], level[1], worst[1], count[0], count[1],
             erased);
    for (int i = 0; i < 2; i++) begin
      if (magnitude(worst[i]) > MER_TOLERANCE_DB) begin
        env.fail($sformatf("%s %.2f dB from its level before the %s step, symbols %0d to %0d",
                           source[i], worst[i], label, step_symbol + RETURN_SYMBOLS, last));
      end
    end
    if (count[0] != count[1]) begin
      env.fail($sformatf("MER_SYMBOL read on %0d of the %0d symbols after the %s step", count[0],
                         count[1], label));
    end
    if (count[1] == 0) env.fail($sformatf("no symbol measured after the %s step", label));
  endtask

  local task automatic level_step(int step, string label);
    int          start_gain;
    int          end_gain;
    int          error;
    int unsigned step_symbol;
    bit          done;

    start_gain = int'(pins.agc_gain);
    env.wait_mid_symbol();
    env.adc_driver.level_step += step;
    step_symbol = int'($floor((env.source.converter.baseband_time() +
                               real'(env.config_h.skip_samples)) /
                              real'(env.source.tx.symbol_samples())));
    $display("%s: level step %0d/16 dB in symbol %0d at %.2f, o_agc_gain 0x%03h", name, step,
             step_symbol, env.symbols_now(), start_gain);
    more_packets(STEP_PACKETS, STEP_SYMBOLS, done);
    end_gain = int'(pins.agc_gain);
    $display("%s: o_agc_gain 0x%03h after %0d packets", name, end_gain, STEP_PACKETS);
    if (pins.lock !== 1'b1) env.fail("lock lost after the level step");
    error = end_gain - start_gain + step;
    if (error > GAIN_TOLERANCE || error < -GAIN_TOLERANCE) begin
      env.fail($sformatf("o_agc_gain moved by %0d for a level step of %0d", end_gain - start_gain,
                         step));
    end
    mer_return(step_symbol, label);
  endtask

  task stimulus();
    level_step(LEVEL_STEP, "falling");
    level_step(-LEVEL_STEP, "rising");
  endtask

  // As the mode test, with flagged packets allowed
  task body();
    bit locked;
    bit done;

    env = new_env();
    configure(env.config_h);
    watchdog_cycles = longint'(lock_symbols) + longint'(packet_symbols) + longint'(extra_symbols);
    watchdog_cycles = (watchdog_cycles + 20) * env.symbol_clocks();
    env.build();
    add_channel();
    env.start();
    env.wait_lock(lock_symbols, locked);
    if (locked) begin
      fork
        watch_readout();
      join_none
      env.wait_packets(min_packets, packet_symbols, done);
    end
    if (locked && done) stimulus();
    env.finish(min_packets, 1'b0);
  endtask
endclass
