// =============================================================================
// cdm_feature_pkg.sv : measurement and lock checks shared by feature tests
// =============================================================================

package cdm_feature_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_tx_pkg::*;
  import cdm_chan_pkg::*;
  import cdm_mon_pkg::*;
  import cdm_lock_pkg::*;
  import cdm_env_pkg::*;

  // ===========================================================================
  // Averaged MER readout against the equalizer-boundary monitor
  // ===========================================================================
  class cdm_mer_check;
    cdm_top_env  env;
    int unsigned average_symbols;
    int unsigned settle_symbols = 6;
    real         limit_db = 0.3;
    int unsigned points;
    int unsigned failures;
    int          points_file;

    function new(cdm_top_env env, int unsigned average_log2);
      this.env = env;
      average_symbols = 1 << average_log2;
      points = 0;
      failures = 0;
      points_file = 0;
    endfunction

    // Correction values recommended by the equalizer datasheet (section 6.4)
    localparam logic [31:0] CORRECTION_QPSK_16QAM = 32'h0000_0000;
    localparam logic [31:0] CORRECTION_64QAM = 32'h0000_0000;

    static function void program_corrections(cdm_top_env env);
      env.firmware.add_write(MER_CORR0, CORRECTION_QPSK_16QAM);
      env.firmware.add_write(MER_CORR1, CORRECTION_64QAM);
    endfunction

    static function logic [31:0] config_value(int unsigned average_log2,
                                              int unsigned carrier_log2 = 4,
                                              bit decision_corr = 1'b1);
      logic [31:0] value = '0;
      value[MER_CFG_AVG_LOG2_SHIFT+:4] = 4'(average_log2);
      value[MER_CFG_CARRIER_LOG2_SHIFT+:4] = 4'(carrier_log2);
      value[MER_CFG_DECISION_CORR_SHIFT] = decision_corr;
      return value;
    endfunction

    // Waits for the next completed average and reads it, with the monitor's
    // MER over the same number of symbols, the last ones it measured, and the
    // transmitted indices of the first and last of them
    task automatic next_average(output real readout_db, output real monitor_db, output bit ok,
                                output int unsigned first_symbol, output int unsigned last_symbol);
      logic [31:0] first;
      logic [31:0] value;
      logic  [2:0] state;
      bit          lock;
      real         limit = env.symbols_now() + 3 * average_symbols + 4;
      int unsigned last;
      ok = 1'b0;
      first_symbol = 0;
      last_symbol = 0;
      env.firmware.read_register(MER_AVERAGE, first);
      while (env.symbols_now() < limit) begin
        repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
        env.firmware.read_register(MER_AVERAGE, value);
        if (value[MER_AVERAGE_VALID_SHIFT] && value != first) begin
          ok = 1'b1;
          break;
        end
      end
      env.poll_state(state, lock);
      readout_db = real'($signed(value[MER_AVERAGE_DB_SHIFT+:16])) / 256.0;
      if (mer_monitor_h == null || mer_monitor_h.measured() < average_symbols) begin
        monitor_db = -1.0;
        ok = 1'b0;
        return;
      end
      last = mer_monitor_h.measured() - 1;
      monitor_db = mer_monitor_h.mer_db(last + 1 - average_symbols, last);
      first_symbol = mer_monitor_h.sent_symbol[last+1-average_symbols];
      last_symbol = mer_monitor_h.sent_symbol[last];
    endtask

    // One C/N point: set the level, let it reach the equalizer, skip one
    // average that may straddle the change, then record the next. check.py
    // compares the readout with the model's MER over the same symbols.
    task automatic point(real cn_db, string label = "");
      real         readout_db;
      real         monitor_db;
      bit          ok;
      int unsigned first_symbol;
      int unsigned last_symbol;
      if (points_file == 0) points_file = $fopen({env.outdir, "/mer_points.txt"}, "w");
      env.source.channel.noise.set_cn(cn_db);
      repeat (settle_symbols * env.symbol_clocks()) @(posedge env.pins.clk);
      next_average(readout_db, monitor_db, ok, first_symbol, last_symbol);
      next_average(readout_db, monitor_db, ok, first_symbol, last_symbol);
      points++;
      $display("METRIC %s mer_point %s cn %.1f readout %.2f monitor %.2f difference %.2f symbols %0d-%0d",
               env.name, label, cn_db, readout_db, monitor_db, readout_db - monitor_db,
               first_symbol, last_symbol);
      if (!ok) begin
        failures++;
        env.fail($sformatf("no fresh MER_AVERAGE at %.1f dB C/N", cn_db));
        return;
      end
      $fwrite(points_file, "point %s %.1f %.4f %0d %0d %.4f\n", label, cn_db, readout_db,
              first_symbol, last_symbol, monitor_db);
      $fflush(points_file);
    endtask

    // Estimate noise correction C_s of the set that the present extent and
    // thresholds select (equalizer datasheet, section 6.8), in dB
    task automatic estimate_correction(output real correction_db, output int unsigned set);
      logic [31:0] chest_cfg;
      logic [31:0] extent;
      logic [31:0] thresholds;
      logic [31:0] threshold2;
      logic [31:0] noise;
      int unsigned span;
      env.firmware.read_register(CHEST_CFG, chest_cfg);
      env.firmware.read_register(EXTENT, extent);
      env.firmware.read_register(INTERP_THR0, thresholds);
      env.firmware.read_register(INTERP_THR1, threshold2);
      span = extent[EXTENT_SPAN_SHIFT+:13];
      if (chest_cfg[CHEST_CFG_INTERP_FORCE_SHIFT]) begin
        set = chest_cfg[CHEST_CFG_INTERP_SET_SHIFT+:2];
      end else if (!extent[EXTENT_VALID_SHIFT]) begin
        set = 3;
      end else begin
        set = int'(span > thresholds[INTERP_THR0_THR0_SHIFT+:13])
            + int'(span > thresholds[INTERP_THR0_THR1_SHIFT+:13])
            + int'(span > threshold2[INTERP_THR1_THR2_SHIFT+:13]);
      end
      case (set)
        0: env.firmware.read_register(EST_NOISE0, noise);
        1: env.firmware.read_register(EST_NOISE1, noise);
        2: env.firmware.read_register(EST_NOISE2, noise);
        default: env.firmware.read_register(EST_NOISE3, noise);
      endcase
      correction_db = real'($signed(noise[EST_NOISE0_DB_SHIFT+:16])) / 256.0;
    endtask

    // Readout against the monitor on the present channel. The monitor sees
    // the equalized cells, which carry the estimate noise, so C_s is taken
    // back from the readout before the two are compared.
    task automatic compare(string label);
      real         readout_db;
      real         monitor_db;
      real         correction_db;
      bit          ok;
      int unsigned first_symbol;
      int unsigned last_symbol;
      int unsigned set;
      next_average(readout_db, monitor_db, ok, first_symbol, last_symbol);
      next_average(readout_db, monitor_db, ok, first_symbol, last_symbol);
      estimate_correction(correction_db, set);
      points++;
      $display("METRIC %s mer_readout %s readout %.2f set %0d correction %.2f monitor %.2f difference %.2f",
               env.name, label, readout_db, set, correction_db, monitor_db,
               readout_db - correction_db - monitor_db);
      readout_db = readout_db - correction_db;
      if (!ok) begin
        failures++;
        env.fail("no fresh MER_AVERAGE");
      end else if (readout_db - monitor_db > limit_db || monitor_db - readout_db > limit_db) begin
        failures++;
        env.fail($sformatf("MER readout %.2f dB against %.2f dB at the equalizer", readout_db,
                           monitor_db));
      end
    endtask
  endclass

  // ===========================================================================
  // Implementation MER at the equalizer boundary
  // ===========================================================================
  // MER of the symbols measured after the first `skip` following lock, against
  // the transmitted cells
  task automatic check_implementation_mer(cdm_top_env env, int unsigned symbols,
                                          int unsigned skip, real floor_db);
      int unsigned first;
      int unsigned last;
      real         mer;
      real         worst;
      if (mer_monitor_h == null) begin
        env.fail("no MER monitor");
        return;
      end
      first = mer_monitor_h.measured() + skip;
      while (mer_monitor_h.measured() < first + symbols) begin
        repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
        if (env.symbols_now() > 400.0) break;
      end
      last = mer_monitor_h.measured() - 1;
      mer = mer_monitor_h.mer_db(first, last);
      worst = mer_monitor_h.worst_symbol_db(first, last);
      $display(
          "METRIC %s equalizer_mer %.2f unweighted %.2f worst_symbol %.2f symbols %0d unmatched %0d",
          env.name, mer, mer_monitor_h.mer_db(first, last, 1'b0), worst, last + 1 - first,
          mer_monitor_h.unmatched);
      if (last + 1 < first + symbols) env.fail("too few equalized symbols measured");
      if (!(mer >= floor_db)) env.fail($sformatf("equalizer MER %.2f dB under %.1f dB", mer, floor_db));
  endtask

  // ===========================================================================
  // Loss and return of lock
  // ===========================================================================
  task automatic wait_unlock(cdm_top_env env, real until_symbol, output bit unlocked,
                             output real at_symbol);
    logic [2:0] state;
    bit         lock;
    unlocked = 1'b0;
    at_symbol = -1.0;
    while (env.symbols_now() < until_symbol) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.poll_state(state, lock);
      if (!lock) begin
        unlocked = 1'b1;
        at_symbol = env.symbols_now();
        return;
      end
    end
  endtask

  // As the environment's wait_lock, but a lock that does not come is only
  // reported
  task automatic wait_lock_reported(cdm_top_env env, int unsigned max_symbols, output bit locked);
    logic [2:0] state;
    bit         lock;
    real        limit = env.symbols_now() + max_symbols;
    locked = 1'b0;
    while (env.symbols_now() < limit && !locked) begin
      repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
      env.poll_state(state, lock);
      locked = lock;
    end
    if (locked) env.lock_symbol = int'(env.symbols_now());
    else $display("%s: no lock within %0d symbols, in %s", env.name, max_symbols, state_name(state));
  endtask

  // Waits until the transmitter has sent `symbols` symbols
  task automatic wait_sent(cdm_top_env env, int unsigned symbols);
    logic [2:0] state;
    bit         lock;
    while (env.source.tx.symbol_count < symbols) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.poll_state(state, lock);
    end
  endtask

  // ===========================================================================
  // First correct packet
  // ===========================================================================
  task automatic wait_first_packet(cdm_top_env env, real max_symbols, output real at_symbol);
    logic [2:0] state;
    bit         lock;
    at_symbol = -1.0;
    while (env.symbols_now() < max_symbols) begin
      repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      if (env.scoreboard.correct > 0) begin
        at_symbol = env.symbols_now();
        return;
      end
    end
    env.poll_state(state, lock);
  endtask

  // ===========================================================================
  // MER readout sweep
  // ===========================================================================
  class cdm_mer_sweep_test extends cdm_top_test;
    mode_e       mode = MODE_2K;
    guard_e      guard = GUARD_1_4;
    const_e      constellation = CONST_64QAM;
    rate_e       rate = RATE_2_3;
    real         points[$];
    int unsigned average_log2 = 2;
    int unsigned lock_symbols = 150;
    int unsigned min_packets = 24;

    function new(string name);
      super.new(name);
    endfunction

    task body();
      cdm_top_env   env;
      cdm_mer_check mer;
      bit           locked;
      bit           done;

      env = new_env();
      env.config_h.mode = mode;
      env.config_h.guard = guard;
      env.config_h.constellation = constellation;
      env.config_h.rate = rate;
      env.build();
      env.source.channel.add_noise(points[0], env.seed * 7 + 3);
      env.firmware.add_write(MER_CFG, cdm_mer_check::config_value(average_log2));
      cdm_mer_check::program_corrections(env);
      mer = new(env, average_log2);
      env.start();
      env.wait_lock(lock_symbols, locked);
      if (locked) begin
        foreach (points[i]) mer.point(points[i], constellation_name(constellation));
        env.wait_packets(min_packets, 40, done);
      end
      env.finish(min_packets);
    endtask
  endclass

  // ===========================================================================
  // Change of multiplex under traffic
  // ===========================================================================
  // The ADC driver moves to a new transmitter at once. With retune set the
  // firmware loads the new tables and writes TX_CFG and CTRL.retune while a
  // packet is on the stream, and that packet must complete. The scoreboard
  // moves to the new transmitter at the first packet of the new multiplex,
  // which may leave before acquisition reaches SYNC.
  //
  // A retune, and a mode change found by the correlator in auto mode, must
  // flush and enter CP_SEARCH from the first flush cycle, so LOCK_STATE is
  // read as soon as the flush is seen. The retune is not counted as a
  // restart and the mode change is, and neither may be followed by another
  // restart before lock.
  task automatic change_multiplex(cdm_top_env env, cdm_tx_config next, bit retune,
                                  int unsigned max_symbols, output bit locked,
                                  input bit check_restart = 1'b0);
    cdm_adc_source source = new(next);
    logic    [2:0] state = 3'(LOCK_STATE_LOCKED);
    bit            lock;
    bit            in_flight;
    real           limit;
    longint        flushes = flush_starts;
    logic   [31:0] restarts_before;
    logic   [31:0] restarts;
    logic   [31:0] value;

    source.start();
    env.allow_lock_loss(retune ? "change of multiplex with a retune" : "change of multiplex");
    env.firmware.config_h = next;
    if (retune) env.firmware.load_tables();
    env.firmware.read_register(RESTART_COUNT, restarts_before);
    env.wait_packet_on_stream(8);
    in_flight = env.sink.in_packet();
    env.adc_driver.source = source;
    lock_invariant().attach(env.name, source);
    flushes = flush_starts;
    if (retune) begin
      env.apb.write(TX_CFG, env.firmware.tx_cfg_value());
      env.apb.write(CTRL, CTRL_ACQ_ENABLE_MASK | CTRL_RETUNE_MASK);
    end
    if (check_restart) fork
      begin
        real flush_limit = env.symbols_now() + max_symbols;
        while (flush_starts == flushes && env.symbols_now() < flush_limit) @(posedge env.pins.clk);
        if (flush_starts == flushes) begin
          env.fail(retune ? "no flush after the retune" : "no flush after the mode change");
        end else begin
          env.apb.read(LOCK_STATE, value);
          $display("%s: flush at symbol %.1f, LOCK_STATE %s", env.name, env.symbols_now(),
                   state_name(value[2:0]));
          if (int'(value[2:0]) != LOCK_STATE_CP_SEARCH) begin
            env.fail($sformatf("LOCK_STATE %s after the %s flush, CP_SEARCH expected",
                               state_name(value[2:0]), retune ? "retune" : "mode-change"));
          end
        end
      end
    join_none
    $display("%s: multiplex changed to %s at cycle %0d%s", env.name, next.describe(), env.cycle,
             in_flight ? ", a packet in flight" : "");
    env.config_h = next;
    reference_tx_h = source.tx;
    if (mer_monitor_h != null) mer_monitor_h.tx = source.tx;
    env.scoreboard.next_tx = source.tx;

    // The packet in flight completes
    while (env.sink.in_packet()) @(posedge env.pins.clk);

    // The old lock must go first, then old packets drain while the new
    // multiplex is acquired up to SYNC
    limit = env.symbols_now() + max_symbols;
    locked = 1'b0;
    lock = 1'b1;
    while (env.symbols_now() < limit && int'(state) >= LOCK_STATE_SYNC) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.poll_state(state, lock);
    end
    if (int'(state) >= LOCK_STATE_SYNC) env.fail("the old lock held after the change");
    while (env.symbols_now() < limit) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.poll_state(state, lock);
      if (int'(state) >= LOCK_STATE_SYNC) break;
    end
    env.wait_lock(max_symbols, locked);
    env.firmware.read_register(RESTART_COUNT, restarts);
    $display("METRIC %s change_restarts %0d", env.name, restarts - restarts_before);
    if (check_restart && restarts - restarts_before != (retune ? 0 : 1)) begin
      env.fail($sformatf("%0d restarts from the change to lock, %0d expected",
                         restarts - restarts_before, retune ? 0 : 1));
    end
  endtask

  // ===========================================================================
  // Packets while locked
  // ===========================================================================
  // Every packet sent must emerge, so while o_lock is high the stream runs at
  // the multiplex's packet rate. Each lock period of L symbols must deliver at
  // least floor(rate * L) - 2 packets, correct or flagged, the two allowing
  // for the packets cut by its two ends. A fall of o_lock, a decoder restart
  // (a sequence break) and a loss of outer sync each open one gap in the
  // stream. The gap is allowed GAP_DELAY symbols after the event, once the
  // packets decoded before it have left and before the outer decoder has
  // found sync again and refilled.
  class cdm_lock_periods;
    localparam real GAP_DELAY = 3.0;

    cdm_top_env  env;
    real         starts   [$];
    real         ends     [$];
    int unsigned packets  [$];
    int unsigned first;
    bit          stop;

    function new(cdm_top_env env);
      this.env = env;
      stop = 1'b0;
    endfunction

    task run();
      fork
        watch_restarts();
      join_none
      forever begin
        while (env.pins.lock !== 1'b1 && !stop) repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
        if (stop) return;
        starts.push_back(env.symbols_now());
        first = env.scoreboard.delivered;
        while (env.pins.lock === 1'b1 && !stop) repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
        if (stop) return;
        ends.push_back(env.symbols_now());
        packets.push_back(env.scoreboard.delivered - first);
        env.scoreboard.allow_gap();
      end
    endtask

    local task watch_restarts();
      longint      seen = decoder_restarts;
      logic [31:0] value;
      bit          sync = 1'b0;
      bit          lost;
      forever begin
        lost = 1'b0;
        while (!lost && !stop) begin
          repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
          env.firmware.read_register(OUTER_STATUS, value);
          lost = (decoder_restarts != seen) || (sync && !value[OUTER_STATUS_SYNC_SHIFT]);
          sync = value[OUTER_STATUS_SYNC_SHIFT];
        end
        if (stop) return;
        seen = decoder_restarts;
        repeat (int'(GAP_DELAY * env.symbol_clocks())) @(posedge env.pins.clk);
        env.scoreboard.allow_gap();
      end
    endtask

    // Stops the watch and closes a period still open
    function void check();
      real rate = real'(env.config_h.info_bits_per_symbol()) / real'(CODEWORD_BYTES * 8);
      int  minimum;
      stop = 1'b1;
      if (starts.size() > ends.size()) begin
        ends.push_back(env.symbols_now());
        packets.push_back(env.scoreboard.delivered - first);
      end
      foreach (packets[i]) begin
        minimum = int'($floor(rate * (ends[i] - starts[i]))) - 2;
        $display("METRIC %s lock_period %.1f to %.1f packets %0d minimum %0d", env.name, starts[i],
                 ends[i], packets[i], minimum);
        if (int'(packets[i]) < minimum) begin
          env.fail($sformatf("%0d packets while locked from symbol %.1f to %.1f, at least %0d expected",
                             packets[i], starts[i], ends[i], minimum));
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Channel tests
  // ===========================================================================
  class cdm_channel_test extends cdm_top_test;
    mode_e       mode = MODE_2K;
    guard_e      guard = GUARD_1_4;
    const_e      constellation = CONST_QPSK;
    rate_e       rate = RATE_1_2;
    bit          auto_mode = 1'b0;
    real         carrier_offset = 0.0;
    real         drift_per_symbol = 0.0;
    real         sampling_ppm = 0.0;
    int unsigned skip_samples = 0;
    real         cn_db = -1.0;
    real         phase_noise_hz = 0.0;
    int unsigned rayleigh_delays[$];
    real         rayleigh_dopplers[$];
    int unsigned echo_delays[$];
    real         echo_amplitudes[$];
    real         main_gain = 1.0;
  
    int unsigned lock_symbols = 150;
    real         first_packet_limit = -1.0;
    int unsigned hold_symbols = 30;
    bit          lock_must_hold = 1'b1;
    bit          clean = 1'b1;
    bit          check_window = 1'b0;
    bit          check_lock_periods = 1'b0;
    bit          lock_required = 1'b1;
    int unsigned min_packets = 24;
  
    function new(string name);
      super.new(name);
    endfunction
  
    task body();
      cdm_top_env          env;
      cdm_lock_periods     periods;
      bit                  locked;
      bit                  unlocked;
      real                 first_packet;
      real                 lost_at = -1.0;
      real                 hold_end;
      logic          [2:0] state;
      bit                  lock;
      logic         [31:0] ber_errors;
      logic         [31:0] ber_bits;
      logic         [31:0] window_early;
      logic         [31:0] window_late;
  
      env = new_env();
      env.config_h.mode = mode;
      env.config_h.guard = guard;
      env.config_h.constellation = constellation;
      env.config_h.rate = rate;
      env.config_h.skip_samples = skip_samples;
      env.build();
      env.firmware.auto_mode = auto_mode;
      env.source.sampling_offset_ppm = sampling_ppm;
      if (main_gain != 1.0 || echo_delays.size() > 0) begin
        foreach (echo_delays[i]) env.source.channel.add_echo(echo_delays[i], echo_amplitudes[i], 0.0);
        env.source.channel.echoes.main_gain = main_gain;
      end
      foreach (rayleigh_delays[i]) begin
        env.source.channel.add_rayleigh(rayleigh_delays[i], 0.0, rayleigh_dopplers[i],
                                        env.seed * 11 + 5);
      end
      if (carrier_offset != 0.0 || drift_per_symbol != 0.0) begin
        env.source.channel.add_drift(carrier_offset, drift_per_symbol, env.seed * 13 + 7);
      end
      if (phase_noise_hz > 0.0) env.source.channel.add_phase_noise(phase_noise_hz, env.seed * 17 + 9);
      if (cn_db > 0.0) env.source.channel.add_noise(cn_db, env.seed * 7 + 3);
      periods = new(env);
      if (!lock_required || !lock_must_hold) env.allow_lock_loss("lock only reported", 1'b1);
      env.start();
      if (check_lock_periods) begin
        fork
          periods.run();
        join_none
      end
  
      if (first_packet_limit > 0.0) begin
        wait_first_packet(env, first_packet_limit + 20.0, first_packet);
        $display("METRIC %s first_correct_packet %.1f symbols after reset, limit %.0f", name,
                 first_packet, first_packet_limit);
        if (first_packet < 0.0 || first_packet > first_packet_limit) begin
          env.fail($sformatf("first correct packet at symbol %.1f, limit %.0f", first_packet,
                             first_packet_limit));
        end
      end
      if (lock_required) env.wait_lock(lock_symbols, locked);
      else wait_lock_reported(env, lock_symbols, locked);
  
      // Lock must hold over the stated number of symbols, and with
      // check_window the window shift must not move over its second half
      if (locked) begin
        hold_end = env.symbols_now() + hold_symbols;
        wait_unlock(env, hold_end - hold_symbols / 2, unlocked, lost_at);
        env.firmware.read_register(LOOP_STATUS, window_early);
        if (!unlocked) wait_unlock(env, hold_end, unlocked, lost_at);
        env.firmware.read_register(LOOP_STATUS, window_late);
        if (check_window) begin
          $display("METRIC %s win_shift %0d then %0d", name,
                   window_early[LOOP_STATUS_WIN_SHIFT_SHIFT+:13],
                   window_late[LOOP_STATUS_WIN_SHIFT_SHIFT+:13]);
          if (window_early[LOOP_STATUS_WIN_SHIFT_SHIFT+:13] !=
              window_late[LOOP_STATUS_WIN_SHIFT_SHIFT+:13])
            env.fail("the window moved after it had settled");
        end
        if (unlocked && lock_must_hold) env.fail($sformatf("lock lost at symbol %.1f", lost_at));
        if (unlocked) begin
          if (!check_lock_periods) env.scoreboard.allow_gap();
          while (env.symbols_now() < hold_end) begin
            repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
            env.poll_state(state, lock);
          end
        end
      end
      if (check_lock_periods) periods.check();
      env.firmware.read_register(BER_ERRORS, ber_errors);
      env.firmware.read_register(BER_BITS, ber_bits);
      $display("METRIC %s lock %0d lost_at %.1f ber %0d/%0d flagged %0d packets %0d", name,
               env.lock_symbol, lost_at, ber_errors, ber_bits, env.scoreboard.flagged,
               env.scoreboard.delivered);
      env.finish(min_packets, clean);
    endtask
  endclass

  class cdm_acq_case extends cdm_channel_test;
    function new(string name, guard_e guard, real offset, real ppm, int unsigned skip);
      super.new(name);
      this.guard = guard;
      auto_mode = 1'b1;
      carrier_offset = offset;
      sampling_ppm = ppm;
      skip_samples = skip;
      first_packet_limit = 140.0;
      hold_symbols = 10;
      min_packets = 8;
      watchdog_cycles = 64'd20_000_000;
    endfunction
  endclass

  class cdm_rayleigh_case extends cdm_channel_test;
    function new(string name, real doppler_hz, bit must_hold);
      super.new(name);
      constellation = CONST_16QAM;
      rayleigh_delays = '{0, 250};
      rayleigh_dopplers = '{doppler_hz, doppler_hz};
      cn_db = 30.0;
      lock_must_hold = must_hold;
      clean = 1'b0;
      hold_symbols = 40;
      min_packets = 12;
      watchdog_cycles = 64'd24_000_000;
    endfunction
  endclass

  // ===========================================================================
  // Post-Viterbi BER against C/N
  // ===========================================================================
  // Lock comes on a clean signal, then the noise steps through the points.
  // A point counts the decoded bits of whole transmitted symbols that carry
  // its noise alone. The first lead_symbols after a step and the last
  // tail_symbols before the next are left out, because their channel
  // estimates take pilots from the other level. Bits and errors come from the
  // bit checker at the decoder boundary, and check.py counts the reference
  // receiver's errors on the same symbols of the same capture.
  class cdm_sensitivity_test extends cdm_top_test;
    const_e      constellation = CONST_64QAM;
    rate_e       rate = RATE_2_3;
    real         lock_cn_db = 30.0;
    real         points[$];
    int unsigned lead_symbols = 4;
    int unsigned measure_symbols = 48;
    int unsigned tail_symbols = 3;
    int unsigned lock_symbols = 150;
    int unsigned min_packets = 100;

    local cdm_top_env  env;
    local int unsigned first_symbol[$];
    local int unsigned last_symbol [$];
    local bit          lock_lost = 1'b0;

    function new(string name);
      super.new(name);
    endfunction

    task body();
      bit          locked;
      int          file;
      int unsigned run_symbols;

      env = new_env();
      env.config_h.constellation = constellation;
      env.config_h.rate = rate;
      env.build();
      env.source.channel.add_noise(lock_cn_db, env.seed * 7 + 3);
      run_symbols = lock_symbols + 40 + points.size() *
          (lead_symbols + measure_symbols + tail_symbols);
      watchdog_cycles = longint'(run_symbols) * longint'(env.symbol_clocks());
      env.start();
      env.wait_lock(lock_symbols, locked);
      if (locked) begin
        wait_aligned();
        foreach (points[i]) step(points[i]);
        env.source.channel.noise.set_cn(lock_cn_db);
        wait_decoded();
        file = $fopen({env.outdir, "/sensitivity.txt"}, "w");
        $fwrite(file, "info_bits_per_symbol %0d\n", env.config_h.info_bits_per_symbol());
        foreach (points[i]) record(file, i);
        $fclose(file);
      end
      env.finish(min_packets, 1'b0);
    endtask

    // Transmitter sample that the channel produces next
    local function longint next_sample();
      return longint'(env.config_h.skip_samples) + env.source.channel.samples;
    endfunction

    local task automatic wait_until_sample(longint sample);
      logic [2:0] state;
      bit         lock;
      while (next_sample() < sample) begin
        repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
        env.poll_state(state, lock);
        if (!lock && !lock_lost) begin
          lock_lost = 1'b1;
          env.fail($sformatf("lock lost at symbol %.1f", env.symbols_now()));
        end
      end
    endtask

    local task automatic wait_aligned();
      real limit = env.symbols_now() + 20.0;
      while ((bit_checker_h == null || bit_checker_h.alignments == 0) && env.symbols_now() < limit)
        repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
      if (bit_checker_h == null || bit_checker_h.alignments == 0)
        env.fail("decoded bits never aligned to the transmitted bits");
    endtask

    // The level changes at the next sample, which opens the next whole symbol
    local task automatic step(real cn_db);
      longint      period = longint'(env.source.tx.symbol_samples());
      longint      change = next_sample();
      int unsigned opened = int'((change + period - 1) / period);
      int unsigned ended;
      env.source.channel.noise.set_cn(cn_db);
      first_symbol.push_back(opened + lead_symbols);
      last_symbol.push_back(opened + lead_symbols + measure_symbols - 1);
      $display("%s: C/N %.2f dB from sample %0d, symbols %0d to %0d counted", env.name, cn_db,
               change, first_symbol[$], last_symbol[$]);
      ended = last_symbol[$] + tail_symbols + 1;
      wait_until_sample(longint'(ended) * period);
    endtask

    // The decoded bits of the last counted symbol have to leave the decoder
    local task automatic wait_decoded();
      longint wanted = (longint'(last_symbol[$]) + 1) * longint'(env.config_h.info_bits_per_symbol());
      real    limit = env.symbols_now() + 20.0;
      while (env.symbols_now() < limit) begin
        if (bit_checker_h != null && bit_checker_h.span_end.size() != 0 &&
            bit_checker_h.span_end[$] >= wanted)
          return;
        repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
      end
      env.fail("decoded bits of the last point never came out");
    endtask

    // Checked bits, errors and equalizer MER of one point
    local function void record(int file, int unsigned index);
      longint width = longint'(env.config_h.info_bits_per_symbol());
      longint low = longint'(first_symbol[index]) * width;
      longint high = (longint'(last_symbol[index]) + 1) * width;
      longint bits = 0;
      longint errors = 0;
      longint overlap;
      real    signal = 0.0;
      real    noise = 0.0;
      int     symbols = 0;
      real    mer_db;

      if (bit_checker_h == null) begin
        env.fail("no decoded-bit checker");
        return;
      end
      foreach (bit_checker_h.span_start[s]) begin
        overlap = ((bit_checker_h.span_end[s] < high) ? bit_checker_h.span_end[s] : high) -
            ((bit_checker_h.span_start[s] > low) ? bit_checker_h.span_start[s] : low);
        if (overlap > 0) bits += overlap;
      end
      foreach (bit_checker_h.error_positions[e]) begin
        if (bit_checker_h.error_positions[e] >= low && bit_checker_h.error_positions[e] < high)
          errors++;
      end
      if (mer_monitor_h != null) begin
        foreach (mer_monitor_h.sent_symbol[m]) begin
          if (mer_monitor_h.sent_symbol[m] < first_symbol[index] ||
              mer_monitor_h.sent_symbol[m] > last_symbol[index])
            continue;
          signal += mer_monitor_h.signal_power[m];
          noise += mer_monitor_h.error_power[m];
          symbols++;
        end
      end
      mer_db = (noise > 0.0) ? 10.0 * $log10(signal / noise) : 0.0;

      $fwrite(file, "point %.2f %0d %0d %0d %0d %.4f %0d\n", points[index], first_symbol[index],
              last_symbol[index], bits, errors, mer_db, symbols);
      $display("METRIC %s point cn %.2f symbols %0d-%0d bits %0d errors %0d ber %.3e mer %.2f",
               env.name, points[index], first_symbol[index], last_symbol[index], bits, errors,
               (bits > 0) ? real'(errors) / real'(bits) : 0.0, mer_db);
      if (bits != high - low) begin
        env.fail($sformatf("%0d of %0d decoded bits checked at %.2f dB C/N", bits, high - low,
                           points[index]));
      end
      if (symbols != int'(measure_symbols)) begin
        env.fail($sformatf("%0d of %0d equalized symbols matched at %.2f dB C/N", symbols,
                           measure_symbols, points[index]));
      end
    endfunction
  endclass

endpackage
