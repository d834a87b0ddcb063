// =============================================================================
// cdm_doppler_test.svh : Doppler, lock detector and profile anchor tests
// =============================================================================

typedef enum int {
  SWITCH_NONE,
  SWITCH_ECHO_ON,
  SWITCH_ECHO_OFF,
  SWITCH_PRE_ECHO_ON
} path_switch_e;

class cdm_doppler_test extends cdm_top_test;
  localparam real         READOUT_TOLERANCE  = 0.2;
  localparam real         READOUT_FLOOR_HZ   = 10.0;
  localparam int unsigned READOUTS           = 4;
  localparam int unsigned READOUT_BLOCKS     = 2;
  localparam int unsigned READOUT_MARGIN     = 64;
  localparam real         PRE_ECHO_AMPLITUDE = 0.501187;  // 6 dB below the main path
  localparam real         RELOCK_SYMBOLS     = 80.0;

  // Transmission and channel
  mode_e                  mode                = MODE_2K;
  guard_e                 guard               = GUARD_1_4;
  const_e                 constellation       = CONST_QPSK;
  rate_e                  rate                = RATE_1_2;
  real                    cn_db               = 30.0;
  int unsigned            rayleigh_delays[$];
  real                    rayleigh_dopplers[$];
  real                    rayleigh_power_db   = 0.0;
  int unsigned            rayleigh_oscillators = cdm_rayleigh_stage::OSCILLATORS;

  // Start of the transmission at a symbol of the superframe, and the first
  // ADC sample that many baseband samples into it
  int unsigned            first_symbol        = 0;
  real                    lead_samples        = 0.0;

  // Fading stops at this transmitted symbol, every path then static at its
  // mean amplitude and phase 0
  int                     static_from_symbol  = -1;

  // Register writes after the class, in order
  int unsigned            extra_address[$];
  logic [31:0]            extra_value[$];

  // Lock settings, followed from DOPPLER by the firmware or one class throughout
  bit                     follow_doppler      = 1'b1;
  int                     fixed_class         = -1;

  // Path switched while locked
  path_switch_e           path_switch         = SWITCH_NONE;
  real                    echo_guard_fraction = 1.0;
  real                    pre_echo_fraction   = 0.4;
  int unsigned            settle_packets      = 12;
  real                    settle_symbols      = 8.0;
  real                    regain_limit        = 16.0;
  real                    observe_symbols     = 40.0;

  // Checks
  bit                     check_readout       = 1'b0;
  int                     readout_below_class = -1;
  bit                     carrier_step        = 1'b0;
  bit                     lock_required       = 1'b1;
  bit                     check_lock_periods  = 1'b0;
  int unsigned            lock_symbols        = 150;
  int unsigned            hold_symbols        = 0;
  int unsigned            run_symbols         = 0;
  real                    flagged_limit       = -1.0;
  bit                     clean_after_lock    = 1'b0;
  int unsigned            min_packets         = 12;

  // Window, extent, reading check and lock state printed every
  // extent_interval symbols from symbol extent_first, or as the plusargs
  // +profile_interval and +profile_first ask
  int unsigned            extent_interval     = 0;
  real                    extent_first        = 0.0;

  // Fading record for check.py: boundary streams, lock periods and decoded bits
  bit                     record_fading       = 1'b0;

  local cdm_top_env        env;
  local cdm_lock_periods   periods;
  local carrier_step_stage step;
  local int unsigned       switched_path;
  local int                fading_file;
  local int unsigned       lost_locked;
  local int unsigned       lost_unlocked;

  function new(string name);
    super.new(name);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel
  // ---------------------------------------------------------------------------
  local function void add_channel();
    cdm_channel  channel = env.source.channel;
    int unsigned ng = env.config_h.ng();
    int unsigned period = env.config_h.nu() / 3;
    int unsigned lead;

    case (path_switch)
      SWITCH_ECHO_ON, SWITCH_ECHO_OFF: begin
        channel.add_echo(int'($floor(echo_guard_fraction * ng + 0.5)), 1.0, 0.0);
        switched_path = 0;
        if (path_switch == SWITCH_ECHO_ON) channel.echoes.switch_path(0, 1'b1, NEVER);
      end

      // The main path is delayed by the lead, so that the weaker path can
      // come before it
      SWITCH_PRE_ECHO_ON: begin
        lead = int'($floor(pre_echo_fraction * (real'(period) - real'(ng)) / 2.0 + 0.5));
        channel.add_echo(lead, 1.0, 0.0);
        channel.add_echo(0, PRE_ECHO_AMPLITUDE, 0.0);
        channel.echoes.main_gain = 0.0;
        switched_path = 1;
        channel.echoes.switch_path(1, 1'b1, NEVER);
      end
      default: ;
    endcase

    foreach (rayleigh_delays[i]) begin
      channel.add_rayleigh(rayleigh_delays[i], rayleigh_power_db, rayleigh_dopplers[i],
                           env.seed * 11 + 5, rayleigh_oscillators);
      if (static_from_symbol >= 0) begin
        channel.hold_rayleigh(i, static_from_symbol, 10.0 ** (rayleigh_power_db / 20.0), 0.0);
      end
    end
    if (carrier_step) begin
      step = new(env.config_h.nu());
      channel.stages.push_back(step);
    end
    if (cn_db > 0.0) channel.add_noise(cn_db, env.seed * 7 + 3);
  endfunction

  // ---------------------------------------------------------------------------
  // Doppler readout
  // ---------------------------------------------------------------------------
  // DOPPLER.spread is f_D·Ts in units of 2^-16
  local function real spread_hz(int unsigned spread);
    real symbol_seconds = real'(env.config_h.nu() + env.config_h.ng()) /
        env.source.channel.sample_rate();
    return real'(spread) / 65536.0 / symbol_seconds;
  endfunction

  // The coherence sums fill over 2^avg_log2 symbols at the reset DOPPLER_CFG
  local function int unsigned readout_wait();
    return (1 << DOPPLER_CFG_RESET[DOPPLER_CFG_AVG_LOG2_SHIFT+:4]) + READOUT_MARGIN;
  endfunction

  // The readings span READOUT_BLOCKS averages, so that they come from
  // different fills of the sums
  local function int unsigned readout_spacing();
    int unsigned span = READOUT_BLOCKS << DOPPLER_CFG_RESET[DOPPLER_CFG_AVG_LOG2_SHIFT+:4];
    return (span + READOUTS - 2) / (READOUTS - 1);
  endfunction

  local task automatic check_doppler_readout();
    real         expected = env.source.channel.declared_doppler_hz();
    real         tolerance = (READOUT_TOLERANCE * expected > READOUT_FLOOR_HZ) ?
        READOUT_TOLERANCE * expected : READOUT_FLOOR_HZ;
    real         limit = env.symbols_now() + readout_wait();
    real         seen;
    bit          valid = 1'b0;
    int unsigned spread;
    int unsigned index;
    real         first_read = 0.0;
    real         span;
    int unsigned average = 1 << DOPPLER_CFG_RESET[DOPPLER_CFG_AVG_LOG2_SHIFT+:4];

    while (!valid && env.symbols_now() < limit) begin
      repeat (env.symbol_clocks()) @(posedge env.pins.clk);
      env.firmware.read_doppler(valid, spread);
    end
    if (!valid) begin
      env.fail($sformatf("DOPPLER.valid still 0 at symbol %.1f", env.symbols_now()));
      return;
    end

    for (int unsigned read = 0; read < READOUTS; read++) begin
      if (read > 0) repeat (readout_spacing() * env.symbol_clocks()) @(posedge env.pins.clk);
      else first_read = env.symbols_now();
      env.firmware.read_doppler(valid, spread);
      seen = spread_hz(spread);
      index = cdm_firmware::doppler_class_of(spread);
      $display("METRIC %s doppler_readout %0d (%.1f Hz) at symbol %.1f, block %0d after the first valid, channel %.1f Hz, %s class",
               name, spread, seen, env.symbols_now(),
               int'($floor((env.symbols_now() - first_read) / real'(average))), expected,
               cdm_firmware::doppler_class_name(index));
      if (!valid) env.fail($sformatf("DOPPLER.valid fell at symbol %.1f", env.symbols_now()));
      if (check_readout && (seen > expected + tolerance || seen < expected - tolerance)) begin
        env.fail($sformatf("DOPPLER reads %.1f Hz, the channel has %.1f Hz, tolerance %.1f Hz",
                           seen, expected, tolerance));
      end
      if (readout_below_class >= 0 && int'(index) >= readout_below_class) begin
        env.fail($sformatf("DOPPLER.spread %0d chooses the %s class, expected below %s", spread,
                           cdm_firmware::doppler_class_name(index),
                           cdm_firmware::doppler_class_name(readout_below_class)));
      end
    end
    span = env.symbols_now() - first_read;
    $display("METRIC %s doppler_readout_span %.1f symbols, limit %0d", name, span,
             READOUT_BLOCKS * average);
    if (span < real'(READOUT_BLOCKS * average)) begin
      env.fail($sformatf("DOPPLER readings span %.1f symbols, under %0d averages", span,
                         READOUT_BLOCKS));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Hold from the first lock
  // ---------------------------------------------------------------------------
  local task automatic hold(real lock_at);
    real held;
    bit  unlocked;
    real lost_at;

    wait_unlock(env, lock_at + hold_symbols, unlocked, lost_at);
    held = unlocked ? lost_at - lock_at : env.symbols_now() - lock_at;
    $display("METRIC %s hold %.1f symbols from first lock at %.1f, limit %0d%s", name, held,
             lock_at, hold_symbols, unlocked ? ", lock lost" : "");
    if (unlocked) begin
      report_loops();
      env.fail($sformatf("lock lost at symbol %.1f, %.1f symbols after first lock, %0d required",
                         lost_at, held, hold_symbols));
    end
  endtask

  local task automatic report_loops();
    logic [31:0] loops;
    logic [31:0] chest;
    logic  [2:0] state;
    bit          lock;
    env.firmware.read_register(LOOP_STATUS, loops);
    env.firmware.read_register(CHEST_STATUS, chest);
    env.firmware.lock_state(state, lock);
    $display("%s: car_lock %0d sam_lock %0d tim_lock %0d tim_fit %0d pilot_phase_ok %0d, %s, at symbol %.1f",
             name, loops[LOOP_STATUS_CAR_LOCK_SHIFT], loops[LOOP_STATUS_SAM_LOCK_SHIFT],
             loops[LOOP_STATUS_TIM_LOCK_SHIFT], loops[LOOP_STATUS_TIM_FIT_SHIFT],
             chest[CHEST_STATUS_PILOT_PHASE_OK_SHIFT], state_name(state), env.symbols_now());
    report_profile();
  endtask

  // Window, extent and reading check as firmware sees them
  local task automatic report_profile();
    logic [31:0] loops;
    logic [31:0] extent;
    logic [31:0] reading;
    logic  [2:0] state;
    bit          lock;
    env.firmware.read_register(LOOP_STATUS, loops);
    env.firmware.read_register(EXTENT, extent);
    env.firmware.read_register(TIM_READING, reading);
    env.firmware.lock_state(state, lock);
    $display("%s: symbol %.2f win_shift %0d EXTENT valid %0d span %0d centre %0d, tim_fit %0d tim_lock %0d, TIM_READING valid %0d moves %0d centroid %0d, %s, o_lock %0d",
             name, env.symbols_now(), loops[LOOP_STATUS_WIN_SHIFT_SHIFT+:13],
             extent[EXTENT_VALID_SHIFT], extent[EXTENT_SPAN_SHIFT+:13],
             $signed(extent[EXTENT_CENTRE_SHIFT+:14]), loops[LOOP_STATUS_TIM_FIT_SHIFT],
             loops[LOOP_STATUS_TIM_LOCK_SHIFT], reading[TIM_READING_VALID_SHIFT],
             reading[TIM_READING_MOVES_SHIFT+:8], $signed(reading[TIM_READING_CENTROID_SHIFT+:14]),
             state_name(state), lock);
  endtask

  // ---------------------------------------------------------------------------
  // Carrier step while locked
  // ---------------------------------------------------------------------------
  // The step is twice the invariant threshold of the programmed CAR_LOCK, and
  // o_lock must fall within the period count of the programmed CAR_DET.
  local task automatic step_carrier();
    cdm_lock_invariant invariant = lock_invariant();
    real               ratio = real'(env.config_h.nu()) /
        real'(env.config_h.nu() + env.config_h.ng());
    real               threshold = 2.0 * real'(invariant.car_lock[CAR_LOCK_THRESHOLD_SHIFT+:16]) /
        65536.0 * ratio;
    int unsigned       limit = invariant.limit_periods(CARRIER);
    longint            step_cycle;
    longint            fall_cycle = -1;
    real               fall;
    bit                locked;
    bit                done;

    env.wait_packets(settle_packets, 80, done);
    if (!done) return;
    env.wait_mid_symbol();

    // A fall before the step would time as zero periods and pass
    if (env.pins.lock !== 1'b1) begin
      env.fail($sformatf("o_lock low at symbol %.2f, before the carrier step", env.symbols_now()));
      return;
    end
    env.allow_lock_loss("carrier step");
    step.offset = 2.0 * threshold;
    step_cycle = env.cycle;
    $display("%s: carrier steps by %.4f spacings, twice the invariant threshold, at symbol %.2f",
             name, step.offset, env.symbols_now());
    while (env.cycle < step_cycle + longint'(limit + 2) * env.symbol_clocks()) begin
      @(posedge env.pins.clk);
      if (fall_cycle < 0 && env.pins.lock !== 1'b1) fall_cycle = env.cycle;
    end
    if (fall_cycle < 0) begin
      env.fail($sformatf("o_lock still high %0d symbol periods after the step, limit %0d",
                         limit + 2, limit));
      return;
    end
    fall = real'(fall_cycle - step_cycle) / env.symbol_clocks();
    $display("METRIC %s lock_fall_periods %.2f limit %0d", name, fall, limit);
    if (fall > real'(limit)) begin
      env.fail($sformatf("o_lock fell %.2f symbol periods after the step, limit %0d", fall, limit));
    end
    env.scoreboard.allow_gap();
    wait_lock_reported(env, int'(RELOCK_SYMBOLS), locked);
    $display("METRIC %s relock %s", name, locked ? $sformatf("at symbol %.1f", env.symbols_now()) :
                                                   "none");
  endtask

  // ---------------------------------------------------------------------------
  // Path switched while locked
  // ---------------------------------------------------------------------------
  // Every 1/16 symbol after the switch the stream is watched, so that a loss
  // of packets can be placed against o_lock and the decoder restarts.
  local task automatic watch_stream(real until_symbol);
    bit          lock_before = (env.pins.lock === 1'b1);
    bit          lock_now;
    longint      restarts = decoder_restarts;
    int unsigned delivered = env.scoreboard.delivered;
    longint      sequence_number = env.scoreboard.last_sequence;
    real         rise_at = -1.0;
    bit          first_after_rise = 1'b0;

    while (env.symbols_now() < until_symbol) begin
      repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      lock_now = (env.pins.lock === 1'b1);
      if (lock_now != lock_before) begin
        $display("%s: o_lock %s at symbol %.2f, packet %0d", name, lock_now ? "rises" : "falls",
                 env.symbols_now(), env.scoreboard.last_sequence);
        if (lock_now) begin
          rise_at = env.symbols_now();
          first_after_rise = 1'b1;
        end
      end
      if (decoder_restarts != restarts) begin
        $display("%s: decoder restart at symbol %.2f, o_lock %0d", name, env.symbols_now(),
                 lock_now);
      end
      if (env.scoreboard.delivered != delivered) begin
        if (first_after_rise) begin
          $display("%s: first packet %0d after the rise of o_lock, %.2f symbols after it", name,
                   env.scoreboard.last_sequence, env.symbols_now() - rise_at);
          first_after_rise = 1'b0;
        end
        if (sequence_number >= 0 && env.scoreboard.last_sequence - sequence_number >
            longint'(env.scoreboard.delivered - delivered)) begin
          $display("%s: packets %0d to %0d missing at symbol %.2f, o_lock %0d", name,
                   sequence_number + 1, env.scoreboard.last_sequence - 1, env.symbols_now(),
                   lock_now);
        end
      end
      lock_before = lock_now;
      restarts = decoder_restarts;
      delivered = env.scoreboard.delivered;
      sequence_number = env.scoreboard.last_sequence;
    end
  endtask

  local task automatic switch_path(real lock_at);
    longint period = longint'(env.source.tx.symbol_samples());
    longint at_symbol;
    real    switched_at;
    real    rise_at;
    real    regain;
    bit     fell = 1'b0;
    bit     lock_seen;
    bit     done;
    bit     on = (path_switch != SWITCH_ECHO_OFF);

    env.wait_packets(settle_packets, 80, done);
    while (env.symbols_now() < lock_at + settle_symbols) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
    end
    at_symbol = env.source.channel.samples / period + 2;
    env.allow_lock_loss($sformatf("path switched %s", on ? "on" : "off"));
    env.source.channel.switch_echo(switched_path, on, int'(at_symbol));
    while (env.source.channel.samples < at_symbol * period) @(posedge env.pins.clk);
    switched_at = env.symbols_now();
    rise_at = switched_at;
    $display("%s: path at %0d samples, %s, switched %s at transmitted symbol %0d, symbol %.1f",
             name, env.source.channel.echoes.delays[switched_path],
             env.source.channel.echoes.describe(), on ? "on" : "off", at_symbol, switched_at);

    fork
      watch_stream(switched_at + observe_symbols);
    join_none

    // The last rise of o_lock after the switch
    lock_seen = 1'b1;
    while (env.symbols_now() < switched_at + observe_symbols) begin
      repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      if (env.pins.lock !== 1'b1 && !fell) begin
        fell = 1'b1;
        $display("%s: o_lock low %.2f symbols after the switch", name,
                 env.symbols_now() - switched_at);
        report_loops();
      end
      if (env.pins.lock === 1'b1 && !lock_seen) rise_at = env.symbols_now();
      lock_seen = (env.pins.lock === 1'b1);
    end
    regain = rise_at - switched_at;
    if (lock_seen) begin
      $display("METRIC %s regain %.2f symbols after the switch, limit %.0f%s", name, regain,
               regain_limit, fell ? ", lock fell" : ", lock never fell");
    end else begin
      $display("METRIC %s regain none, o_lock low %.0f symbols after the switch, limit %.0f", name,
               observe_symbols, regain_limit);
    end
    if (!lock_seen) env.fail($sformatf("no lock %.0f symbols after the switch", observe_symbols));
    else if (regain > regain_limit) begin
      env.fail($sformatf("lock regained %.2f symbols after the switch, limit %.0f", regain,
                         regain_limit));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fading record
  // ---------------------------------------------------------------------------
  // Each rise and fall of o_lock is written with the packet and bit counts so
  // far, the alignment and position of the bit checker and the packets lost,
  // so that check.py can split the run into lock periods and count the
  // model's bit errors over exactly the bits that the block's were counted on.
  // The boundary record takes the same mark, which places the FFT windows in
  // the lock periods.
  local function void write_mark(string label);
    longint checked = (bit_checker_h == null) ? 0 : bit_checker_h.bits_checked;
    longint errors = (bit_checker_h == null) ? 0 : bit_checker_h.bit_errors;
    int     span = (bit_checker_h == null) ? -1 : int'(bit_checker_h.span_end.size()) - 1;
    longint position = (span < 0) ? -1 : bit_checker_h.span_end[span];
    $fwrite(fading_file, "%s %.3f %0d %0d %0d %0d %0d %0d %0d %0d\n", label, env.symbols_now(),
            env.scoreboard.delivered, env.scoreboard.flagged, checked, errors, span, position,
            lost_locked, lost_unlocked);
    if (boundary_file != 0) $fwrite(boundary_file, "M %s %.3f\n", label, env.symbols_now());
  endfunction

  // A jump in the packet numbers counts as lost while locked only when o_lock
  // stayed high since the packet before it. The packets after a relock jump
  // over those lost while o_lock was low, which the lock periods allow.
  local task automatic watch_fading();
    bit          lock_before = 1'b0;
    bit          lock_now;
    bit          low_since_packet = 1'b1;
    int unsigned delivered = 0;
    longint      sequence_number = -1;
    longint      skipped;
    forever begin
      repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      lock_now = (env.pins.lock === 1'b1);
      if (!lock_now) low_since_packet = 1'b1;

      // Packets lost
      if (env.scoreboard.delivered != delivered) begin
        skipped = env.scoreboard.last_sequence - sequence_number -
            longint'(env.scoreboard.delivered - delivered);
        if (sequence_number >= 0 && env.scoreboard.last_sequence >= 0 && skipped > 0) begin
          if (low_since_packet) lost_unlocked += int'(skipped);
          else lost_locked += int'(skipped);
        end
        low_since_packet = !lock_now;
        delivered = env.scoreboard.delivered;
        sequence_number = env.scoreboard.last_sequence;
      end

      if (lock_now != lock_before) write_mark(lock_now ? "rise" : "fall");
      lock_before = lock_now;
    end
  endtask

  // Every change of the tuner word that the ADC applies, with the number of
  // samples converted so far, so that the model can undo the tuner's steps
  local task automatic watch_gain();
    logic [AGC_GAIN_W-1:0] word = 'x;
    forever begin
      @(posedge env.pins.clk);
      if (env.adc_driver.tuner_word() !== word) begin
        word = env.adc_driver.tuner_word();
        $fwrite(fading_file, "gain %0d %0d\n", env.source.samples, word);
      end
    end
  endtask

  local function void open_fading();
    boundary_file = $fopen({env.outdir, "/boundary.txt"}, "w");
    fading_file = $fopen({env.outdir, "/fading.txt"}, "w");
    if (boundary_file == 0 || fading_file == 0) env.fail("cannot open the fading record");
  endfunction

  // Spans and wrong bits are positions in the transmitted information bits
  local function void close_fading();
    if (fading_file == 0) return;
    write_mark("end");
    if (bit_checker_h != null) begin
      foreach (bit_checker_h.span_start[i]) begin
        $fwrite(fading_file, "span %0d %0d\n", bit_checker_h.span_start[i],
                bit_checker_h.span_end[i]);
      end
      foreach (bit_checker_h.error_positions[i]) begin
        $fwrite(fading_file, "error %0d\n", bit_checker_h.error_positions[i]);
      end
    end
    $fwrite(fading_file, "clipped %0d\n", env.source.adc.clip_count);
    $fclose(fading_file);
    fading_file = 0;
    if (boundary_file != 0) $fclose(boundary_file);
    boundary_file = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Profile extent
  // ---------------------------------------------------------------------------
  local task automatic watch_extent();
    real next = extent_first;
    forever begin
      while (env.symbols_now() < next) repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      next += extent_interval;
      report_profile();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  task body();
    bit          locked;
    real         lock_at;
    real         fraction;
    int unsigned symbols;
    logic  [2:0] state;
    bit          lock;
    int unsigned flagged_at_lock;
    logic [31:0] extent;

    // A trace run can ask for the profile every few symbols
    if (extent_interval == 0) begin
      void'($value$plusargs("profile_interval=%d", extent_interval));
      void'($value$plusargs("profile_first=%f", extent_first));
    end

    env = new_env();
    env.config_h.mode = mode;
    env.config_h.guard = guard;
    env.config_h.constellation = constellation;
    env.config_h.rate = rate;
    env.config_h.skip_samples = first_symbol * (env.config_h.nu() + env.config_h.ng());
    env.build();
    env.source.lead_time = lead_samples;
    add_channel();
    if (!lock_required) env.allow_lock_loss("lock only reported", 1'b1);
    if (fixed_class >= 0) begin
      env.firmware.add_doppler_class(fixed_class);
    end else if (follow_doppler) begin
      env.firmware.add_doppler_class(cdm_firmware::DOPPLER_MODERATE);
    end
    foreach (extra_address[i]) env.firmware.add_write(extra_address[i], extra_value[i]);
    symbols = lock_symbols + hold_symbols + run_symbols + 40;
    if (check_readout || readout_below_class >= 0) begin
      symbols += readout_wait() + READOUTS * readout_spacing();
    end
    if (path_switch != SWITCH_NONE) symbols += 80 + int'(observe_symbols);
    if (carrier_step) symbols += 120;
    watchdog_cycles = longint'(symbols) * longint'(env.symbol_clocks());
    periods = new(env);

    if (record_fading) open_fading();
    env.start();
    if (record_fading) begin
      fork
        watch_fading();
        watch_gain();
      join_none
    end
    if (follow_doppler && fixed_class < 0) begin
      fork
        env.firmware.follow_doppler(env.symbol_clocks());
      join_none
    end
    // Every test allows the gaps of a lock fall or decoder restart, and only
    // some check the packets of each lock period
    fork
      periods.run();
    join_none
    if (extent_interval > 0) begin
      fork
        watch_extent();
      join_none
    end

    if (lock_required) env.wait_lock(lock_symbols, locked);
    else wait_lock_reported(env, lock_symbols, locked);
    lock_at = env.symbols_now();
    flagged_at_lock = env.scoreboard.flagged;
    if (!locked) begin
      report_loops();
      env.firmware.read_register(EXTENT, extent);
      env.firmware.lock_state(state, lock);
      $display("METRIC %s no lock at symbol %.1f, %s, EXTENT.span %0d valid %0d, %0d packets %0d flagged",
               name, env.symbols_now(), state_name(state), extent[EXTENT_SPAN_SHIFT+:13],
               extent[EXTENT_VALID_SHIFT], env.scoreboard.delivered, env.scoreboard.flagged);
    end
    if (locked && hold_symbols > 0) hold(lock_at);
    if (check_readout || readout_below_class >= 0) check_doppler_readout();
    if (locked && carrier_step) step_carrier();
    if (locked && path_switch != SWITCH_NONE) switch_path(lock_at);
    while (env.symbols_now() < lock_at + run_symbols) begin
      repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
      env.poll_state(state, lock);
    end
    env.firmware.doppler_stop = 1'b1;
    if (check_lock_periods || path_switch != SWITCH_NONE) periods.check();
    else periods.stop = 1'b1;

    $display("METRIC %s doppler_class %s, %0d class changes, last DOPPLER.spread %0d", name,
             cdm_firmware::doppler_class_name(env.firmware.doppler_class),
             env.firmware.doppler_class_changes, env.firmware.doppler_spread);
    fraction = (env.scoreboard.delivered == 0) ? 1.0 :
        real'(env.scoreboard.flagged) / real'(env.scoreboard.delivered);
    // A recorded test leaves the packet verdict to check.py, which also
    // prints the model's figures on the same capture
    if (flagged_limit >= 0.0) begin
      $display("METRIC %s flagged_fraction %.4f of %0d packets, limit %.2f", name, fraction,
               env.scoreboard.delivered, flagged_limit);
      if (!record_fading && fraction > flagged_limit) begin
        env.fail($sformatf("%0d of %0d packets flagged, limit %.2f", env.scoreboard.flagged,
                           env.scoreboard.delivered, flagged_limit));
      end
    end
    if (clean_after_lock && locked) begin
      env.finish_hold();
      $display("METRIC %s flagged_after_lock %0d of %0d packets after lock at symbol %.1f", name,
               env.scoreboard.flagged - flagged_at_lock, env.scoreboard.delivered, lock_at);
      if (env.scoreboard.flagged != flagged_at_lock) begin
        env.fail($sformatf("%0d packets flagged after lock at symbol %.1f",
                           env.scoreboard.flagged - flagged_at_lock, lock_at));
      end
    end
    close_fading();
    env.finish(min_packets, 1'b0);
  endtask
endclass
