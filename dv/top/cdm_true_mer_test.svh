// =============================================================================
// cdm_true_mer_test.svh : MER readouts recorded for the true-MER checks
// =============================================================================

// MER_AVERAGE and NOISE_VAR at C/N steps, and the per-carrier MER over long
// windows, each written to true_mer_points.txt with the transmitted symbols
// that it covers. check.py compares them with the true MER of the capture.
class cdm_true_mer_test extends cdm_top_test;
  mode_e                 mode = MODE_2K;
  guard_e                guard = GUARD_1_4;
  const_e                constellation = CONST_64QAM;
  rate_e                 rate = RATE_2_3;
  int unsigned           echo_delay = 0;
  real                   echo_amplitude = 1.0;
  real                   points[$];
  real                   carrier_points[$];
  int unsigned           average_log2 = 2;
  int unsigned           carrier_log2 = 8;
  int unsigned           lock_symbols = 150;
  int unsigned           min_packets = 24;
  int unsigned           settle_symbols = 6;
  local cdm_top_env      env;
  local cdm_mer_check    mer;
  local int              points_file;

  function new(string name);
    super.new(name);
  endfunction

  task body();
    bit locked;
    bit done;

    env = new_env();
    env.config_h.mode = mode;
    env.config_h.guard = guard;
    env.config_h.constellation = constellation;
    env.config_h.rate = rate;
    env.build();
    if (echo_delay > 0) env.source.channel.add_echo(echo_delay, echo_amplitude, 0.0);
    env.source.channel.add_noise(points.size() > 0 ? points[0] : carrier_points[0], env.seed * 7 + 3);
    env.firmware.add_write(MER_CFG, cdm_mer_check::config_value(average_log2, carrier_log2));
    cdm_mer_check::program_corrections(env);
    mer = new(env, average_log2);
    env.start();
    env.wait_lock(lock_symbols, locked);
    if (locked) begin
      points_file = $fopen({env.outdir, "/true_mer_points.txt"}, "w");
      if (points_file == 0) env.fail("cannot open true_mer_points.txt");
      foreach (points[i]) average_point(points[i]);
      foreach (carrier_points[i]) carrier_point(carrier_points[i]);
      if (points_file != 0) $fclose(points_file);
      env.wait_packets(min_packets, 40, done);
    end
    env.finish(min_packets);
  endtask

  // ---------------------------------------------------------------------------
  // Averaged MER and noise variance
  // ---------------------------------------------------------------------------
  // NOISE_VAR is updated with MER_AVERAGE, so it is read at once after a fresh
  // average. The mean |H|^2 of the last estimated symbols gives the level of Y
  // that NOISE_VAR is expressed in.
  local task automatic average_point(real cn_db);
    real         readout_db;
    real         monitor_db;
    bit          ok;
    int unsigned first_symbol;
    int unsigned last_symbol;
    logic [31:0] noise_var;
    real         channel_power;

    env.source.channel.noise.set_cn(cn_db);
    repeat (settle_symbols * env.symbol_clocks()) @(posedge env.pins.clk);
    mer.next_average(readout_db, monitor_db, ok, first_symbol, last_symbol);
    mer.next_average(readout_db, monitor_db, ok, first_symbol, last_symbol);
    env.firmware.read_register(NOISE_VAR, noise_var);
    channel_power = estimate_power();
    $display("METRIC %s average cn %.1f readout %.2f monitor %.2f noise_var %0d channel_power %.5f symbols %0d-%0d",
             env.name, cn_db, readout_db, monitor_db, noise_var, channel_power, first_symbol,
             last_symbol);
    if (!ok) begin
      env.fail($sformatf("no fresh MER_AVERAGE at %.1f dB C/N", cn_db));
      return;
    end
    if (!(channel_power > 0.0)) begin
      env.fail($sformatf("no channel estimate seen at %.1f dB C/N", cn_db));
      return;
    end
    if (points_file != 0) begin
      $fwrite(points_file, "average %s %.1f %.4f %0d %0d %0d %.6f %.4f\n",
              constellation_name(constellation), cn_db, readout_db, first_symbol, last_symbol,
              noise_var, channel_power, monitor_db);
      $fflush(points_file);
    end
  endtask

  // Mean |H|^2 over every carrier of the estimated symbols the boundary
  // monitor keeps, in units of a unit channel
  local function real estimate_power();
    real         total = 0.0;
    int unsigned count = 0;
    if (capture_monitor_h == null) return 0.0;
    foreach (capture_monitor_h.symbols[1][s]) begin
      foreach (capture_monitor_h.symbols[1][s][k]) begin
        total += (real'(capture_monitor_h.symbols[1][s][k].re) ** 2 +
                  real'(capture_monitor_h.symbols[1][s][k].im) ** 2) / (CELL_UNIT * CELL_UNIT);
        count++;
      end
    end
    return (count > 0) ? total / count : 0.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-carrier MER
  // ---------------------------------------------------------------------------
  // The arm is written just after the monitor has measured a symbol, in the
  // gap before the next one reaches the equalizer, so the measurement covers
  // the next 2^n symbols that the monitor matches.
  local task automatic carrier_point(real cn_db);
    int unsigned symbols = 1 << carrier_log2;
    int unsigned start;
    int unsigned unmatched;
    int unsigned first_symbol;
    int unsigned last_symbol;
    int unsigned carriers = (mode == MODE_2K) ? K_2K : K_8K;
    logic [31:0] value;
    real         limit;
    bit          done;

    env.source.channel.noise.set_cn(cn_db);
    repeat (settle_symbols * env.symbol_clocks()) @(posedge env.pins.clk);
    env.apb.write(IRQ_STATUS, IRQ_STATUS_MER_DONE_MASK);
    if (mer_monitor_h == null) begin
      env.fail("no MER monitor");
      return;
    end
    start = mer_monitor_h.measured();
    limit = env.symbols_now() + 4;
    while (mer_monitor_h.measured() == start && env.symbols_now() < limit) begin
      @(posedge env.pins.clk);
    end
    start = mer_monitor_h.measured();
    unmatched = mer_monitor_h.unmatched;
    env.apb.write(MEAS_CMD, MEAS_CMD_CARRIER_ARM_MASK);
    if (mer_monitor_h.collecting) begin
      env.fail("per-carrier MER armed while a symbol reached the equalizer");
      return;
    end

    limit = env.symbols_now() + symbols + 12;
    done = 1'b0;
    while (env.symbols_now() < limit && !done) begin
      repeat (env.symbol_clocks() / 2) @(posedge env.pins.clk);
      env.firmware.read_register(MEAS_STATUS, value);
      done = value[MEAS_STATUS_CARRIER_DONE_SHIFT];
    end
    if (!done) begin
      env.fail($sformatf("per-carrier MER not done at %.1f dB C/N", cn_db));
      return;
    end
    if (mer_monitor_h.measured() < start + symbols || mer_monitor_h.unmatched != unmatched) begin
      env.fail("equalized symbols of the per-carrier window not all matched");
      return;
    end
    first_symbol = mer_monitor_h.sent_symbol[start];
    last_symbol = mer_monitor_h.sent_symbol[start+symbols-1];
    if (last_symbol - first_symbol != symbols - 1) begin
      env.fail($sformatf("per-carrier window holds symbols %0d to %0d", first_symbol, last_symbol));
      return;
    end
    $display("METRIC %s carrier cn %.1f symbols %0d-%0d", env.name, cn_db, first_symbol, last_symbol);
    if (points_file == 0) return;
    $fwrite(points_file, "carrier %s %.1f %0d %0d %0d\n", constellation_name(constellation), cn_db,
            first_symbol, last_symbol, carriers);
    for (int unsigned k = 0; k < carriers; k++) begin
      env.apb.read(TABLE_CARRIER_MER_BASE + 4 * k, value);
      $fwrite(points_file, "word %0d %08h\n", k, value);
    end
    $fflush(points_file);
  endtask
endclass
