// =============================================================================
// test.svh : per-carrier MER length held from the start of a measurement
// =============================================================================

// A measurement of 4 symbols is armed, and MER_CFG.carrier_log2 is raised to
// 10 once it runs. The length is taken at the start, so the result must come
// after the 4 symbols, with every data carrier measured and the pilot and TPS
// carriers marked. Arming again must show the window as not measured.
class top_2k_carrier_length extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS  = 150;
  localparam int unsigned MIN_PACKETS   = 24;
  localparam int unsigned SHORT_LOG2    = 2;
  localparam int unsigned LONG_LOG2     = 10;
  localparam real         RAISE_AT      = 2.0;
  localparam real         DONE_LIMIT    = 6.5;
  localparam real         CN_DB         = 30.0;
  localparam real         LOW_DB        = 10.0;
  localparam real         HIGH_DB       = 50.0;

  function new();
    super.new("top_2k_carrier_length");
    watchdog_cycles = 64'd30_000_000;
  endfunction

  local task automatic check_words(cdm_top_env env);
    logic [31:0] value;
    bit          marked  [K_2K];
    int unsigned wrong   = 0;
    int unsigned outside = 0;
    int unsigned count   = 0;
    real         mer;

    foreach (marked[k]) marked[k] = 1'b0;
    foreach (env.config_h.tables.cp_2k[i]) marked[env.config_h.tables.cp_2k[i]] = 1'b1;
    foreach (env.config_h.tables.tps_2k[i]) marked[env.config_h.tables.tps_2k[i]] = 1'b1;
    for (int unsigned k = 0; k < K_2K; k++) begin
      env.apb.read(TABLE_CARRIER_MER_BASE + 4 * k, value);
      if (value[31] != marked[k]) begin
        if (wrong == 0) begin
          env.fail($sformatf("carrier %0d reads 0x%08h, not measured expected %0d", k, value,
                             marked[k]));
        end
        wrong++;
      end
      if (!value[31]) begin
        mer = real'($signed(value[15:0])) / 256.0;
        count++;
        if (mer < LOW_DB || mer > HIGH_DB) outside++;
      end
    end
    $display("METRIC %s measured_carriers %0d wrong_flags %0d outside_range %0d", name, count,
             wrong, outside);
    if (outside != 0) begin
      env.fail($sformatf("%0d carriers outside %.0f to %.0f dB at %.0f dB C/N", outside, LOW_DB,
                         HIGH_DB, CN_DB));
    end
  endtask

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          done;
    logic [31:0] value;
    real         armed;
    real         taken = -1.0;
    int unsigned data_carrier;

    env = new_env();
    env.build();
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(MER_CFG, cdm_mer_check::config_value(2, SHORT_LOG2));
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (!locked) begin
      env.finish(MIN_PACKETS);
      return;
    end

    // Arm, then raise the length while the measurement runs
    env.apb.write(IRQ_STATUS, IRQ_STATUS_MER_DONE_MASK);
    env.apb.write(MEAS_CMD, MEAS_CMD_CARRIER_ARM_MASK);
    armed = env.symbols_now();
    repeat (int'(RAISE_AT * env.symbol_clocks())) @(posedge env.pins.clk);
    env.apb.read(MEAS_STATUS, value);
    if (!value[MEAS_STATUS_CARRIER_BUSY_SHIFT]) begin
      env.fail($sformatf("carrier_busy low %.1f symbols after carrier_arm", RAISE_AT));
    end
    env.apb.write(MER_CFG, cdm_mer_check::config_value(2, LONG_LOG2));
    $display("%s: carrier_log2 raised to %0d at %.2f symbols after the arm", name, LONG_LOG2,
             env.symbols_now() - armed);

    while (env.symbols_now() < armed + 2.0 * DONE_LIMIT) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.apb.read(MEAS_STATUS, value);
      if (value[MEAS_STATUS_CARRIER_DONE_SHIFT]) begin
        taken = env.symbols_now() - armed;
        break;
      end
    end
    $display("METRIC %s carrier_done_symbols %.2f", name, taken);
    if (taken < 0.0 || taken > DONE_LIMIT) begin
      env.fail($sformatf("per-carrier result of %0d symbols not held %.1f symbols after the arm",
                         1 << SHORT_LOG2, DONE_LIMIT));
    end else begin
      env.apb.read(IRQ_RAW, value);
      if (!value[IRQ_RAW_MER_DONE_SHIFT]) env.fail("IRQ_RAW.mer_done clear with a result held");
      check_words(env);

      // A new arm discards the result
      data_carrier = 1;
      while (data_carrier % 3 == 0) data_carrier++;
      env.apb.write(MEAS_CMD, MEAS_CMD_CARRIER_ARM_MASK);
      env.apb.read(TABLE_CARRIER_MER_BASE + 4 * data_carrier, value);
      if (value !== 32'h8000_0000) begin
        env.fail($sformatf("carrier %0d reads 0x%08h after a new arm", data_carrier, value));
      end
    end
    env.wait_packets(MIN_PACKETS, 60, done);
    env.finish(MIN_PACKETS);
  endtask
endclass
