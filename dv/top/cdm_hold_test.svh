// =============================================================================
// cdm_hold_test.svh : lock and hold tests through fading channels
// =============================================================================

// Acquires on the channel the fields set, then holds lock for hold_symbols
// from the first lock, or switches an echo path after lock and times the
// return of lock. Every figure printed is compared with its limit here.
class cdm_hold_test extends cdm_top_test;
  mode_e            mode                    = MODE_2K;
  guard_e           guard                   = GUARD_1_4;
  const_e           constellation           = CONST_QPSK;
  rate_e            rate                    = RATE_1_2;
  real              cn_db                   = 30.0;
  int unsigned      rayleigh_delays    [$];
  real              rayleigh_dopplers  [$];
  real              phase_noise_hz          = 0.0;
  real              sampling_ppm            = 0.0;
  bit               tuner_oscillator        = 1'b0;

  // Echo switched on or off after lock, beside a unit main path
  bit               switch_echo             = 1'b0;
  bit               switch_on               = 1'b1;
  real              echo_guard_fraction     = 0.9;
  int unsigned      settle_packets          = 12;
  real              settle_symbols          = 8.0;
  real              regain_limit            = 16.0;
  real              observe_symbols         = 40.0;

  // Limits
  int unsigned      lock_symbols            = 150;
  real              first_packet_limit      = -1.0;
  int unsigned      hold_symbols            = 0;
  real              flagged_limit           = -1.0;
  bit               clean                   = 1'b0;
  int unsigned      min_packets             = 12;

  local cdm_top_env env;

  function new(string name);
    super.new(name);
  endfunction

  local function void add_channel();
    int unsigned echo_delay;
    if (switch_echo) begin
      echo_delay = int'(echo_guard_fraction * env.config_h.ng());
      env.source.channel.add_echo(echo_delay, 1.0, 0.0);
      // Absent until the switch
      if (switch_on) env.source.channel.echoes.switch_path(0, 1'b1, NEVER);
    end
    foreach (rayleigh_delays[i]) begin
      env.source.channel.add_rayleigh(rayleigh_delays[i], 0.0, rayleigh_dopplers[i],
                                      env.seed * 11 + 5);
    end
    if (phase_noise_hz > 0.0) env.source.channel.add_phase_noise(phase_noise_hz, env.seed * 17 + 9);
    if (cn_db > 0.0) env.source.channel.add_noise(cn_db, env.seed * 7 + 3);
    env.source.sampling_offset_ppm = sampling_ppm;
    env.source.tuner_oscillator = tuner_oscillator;
  endfunction

  // ---------------------------------------------------------------------------
  // Hold from the first lock
  // ---------------------------------------------------------------------------
  local task automatic hold(real lock_at);
    real hold_end = lock_at + hold_symbols;
    real held;
    bit  unlocked;
    real lost_at;

    wait_unlock(env, hold_end, unlocked, lost_at);
    held = unlocked ? lost_at - lock_at : env.symbols_now() - lock_at;
    $display("METRIC %s hold %.1f symbols from first lock at %.1f, limit %0d%s", name, held,
             lock_at, hold_symbols, unlocked ? ", lock lost" : "");
    if (unlocked) begin
      report_loops();
      env.fail($sformatf(
               "lock lost at symbol %.1f, %.1f symbols after first lock, %0d required",
               lost_at,
               held,
               hold_symbols
               ));
    end
  endtask

  // The lock conditions, read once after o_lock fell or when lock did not come
  local task automatic report_loops();
    logic [31:0] loops;
    logic [31:0] chest;
    logic [31:0] tps;
    env.firmware.read_register(LOOP_STATUS, loops);
    env.firmware.read_register(CHEST_STATUS, chest);
    env.firmware.read_register(TPS_STATUS, tps);
    $display("%s: car_lock %0d sam_lock %0d tim_lock %0d at symbol %.1f", name,
             loops[LOOP_STATUS_CAR_LOCK_SHIFT], loops[LOOP_STATUS_SAM_LOCK_SHIFT],
             loops[LOOP_STATUS_TIM_LOCK_SHIFT], env.symbols_now());
    $display("%s: pilot_phase_ok %0d pilot_phase_fail %0d phase_mismatch %0d", name,
             chest[CHEST_STATUS_PILOT_PHASE_OK_SHIFT], chest[CHEST_STATUS_PILOT_PHASE_FAIL_SHIFT],
             tps[TPS_STATUS_PHASE_MISMATCH_SHIFT]);
  endtask

  // ---------------------------------------------------------------------------
  // Echo switched after lock
  // ---------------------------------------------------------------------------
  local task automatic switch_path(real lock_at);
    longint       period = longint'(env.source.tx.symbol_samples());
    longint       at_symbol;
    real          switched_at;
    real          rise_at;
    real          regain;
    bit           fell = 1'b0;
    bit           lock_seen;
    bit           done;
    logic   [2:0] state;
    bit           lock;

    env.wait_packets(settle_packets, 80, done);
    while (env.symbols_now() < lock_at + settle_symbols) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
    end
    at_symbol = env.source.channel.samples / period + 2;
    env.allow_lock_loss($sformatf("echo switched %s", switch_on ? "on" : "off"));
    env.source.channel.switch_echo(0, switch_on, int'(at_symbol));
    while (env.source.channel.samples < at_symbol * period) @(posedge env.pins.clk);
    switched_at = env.symbols_now();
    rise_at = switched_at;
    $display("%s: echo at %0d samples switched %s at transmitted symbol %0d, symbol %.1f", name,
             env.source.channel.echoes.delays[0], switch_on ? "on" : "off", at_symbol, switched_at);

    // The last rise of o_lock after the switch, sampled every 1/16 symbol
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
    env.poll_state(state, lock);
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
      env.fail($sformatf(
               "lock regained %.2f symbols after the switch, limit %.0f", regain, regain_limit));
    end
  endtask

  task body();
    cdm_lock_periods periods;
    bit              locked;
    real             first_packet;
    real             lock_at;
    real             fraction;
    int unsigned     run_symbols;

    env = new_env();
    env.config_h.mode = mode;
    env.config_h.guard = guard;
    env.config_h.constellation = constellation;
    env.config_h.rate = rate;
    env.build();
    add_channel();
    run_symbols = lock_symbols + hold_symbols + 40;
    if (switch_echo) run_symbols += 80 + int'(observe_symbols);
    watchdog_cycles = longint'(run_symbols) * longint'(env.symbol_clocks());
    periods = new(env);
    env.start();
    if (switch_echo) begin
      fork
        periods.run();
      join_none
    end

    if (first_packet_limit > 0.0) begin
      wait_first_packet(env, first_packet_limit + 20.0, first_packet);
      $display("METRIC %s first_correct_packet %.1f symbols after reset, limit %.0f", name,
               first_packet, first_packet_limit);
      if (first_packet < 0.0 || first_packet > first_packet_limit) begin
        env.fail($sformatf(
                 "first correct packet at symbol %.1f, limit %.0f", first_packet, first_packet_limit
                 ));
      end
    end
    env.wait_lock(lock_symbols, locked);
    lock_at = env.symbols_now();
    if (!locked) report_loops();
    if (locked) begin
      if (hold_symbols > 0) hold(lock_at);
      if (switch_echo) switch_path(lock_at);
    end
    if (switch_echo) periods.check();

    fraction = (env.scoreboard.delivered == 0) ? 1.0 :
        real'(env.scoreboard.flagged) / real'(env.scoreboard.delivered);
    if (flagged_limit >= 0.0) begin
      $display("METRIC %s flagged_fraction %.4f of %0d packets, limit %.2f", name, fraction,
               env.scoreboard.delivered, flagged_limit);
      if (fraction > flagged_limit) begin
        env.fail($sformatf(
                 "%0d of %0d packets flagged, limit %.2f",
                 env.scoreboard.flagged,
                 env.scoreboard.delivered,
                 flagged_limit
                 ));
      end
    end
    env.finish(min_packets, clean);
  endtask
endclass
