// =============================================================================
// test.svh : status and counter registers during a held soft reset
// =============================================================================

// A soft reset is written while a packet is on the stream and held for two
// symbols. Inside the hold every status and counter register must read its
// reset value, FE_STATUS with the tuner gain back at AGC_INIT, while the
// statistics, restart count and configuration keep their values. The block
// must then lock again and deliver clean packets.
class top_2k_flush_status extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS  = 150;
  localparam int unsigned MIN_PACKETS   = 24;
  localparam int unsigned HOLD_SYMBOLS  = 2;
  localparam int unsigned SETTLE_CLOCKS = 64;
  localparam real         CN_DB         = 30.0;

  function new();
    super.new("top_2k_flush_status");
    watchdog_cycles = 64'd40_000_000;
  endfunction

  local task automatic expect_value(cdm_top_env env, string register_name,
                                    int unsigned address, logic [31:0] expected);
    logic [31:0] value;
    env.apb.read(address, value);
    if (value !== expected) begin
      env.fail($sformatf("%s reads 0x%08h inside the soft reset, expected 0x%08h", register_name,
                         value, expected));
    end
  endtask

  // Runs while env.soft_reset waits out its hold, so the two never share the bus
  local task automatic check_hold(cdm_top_env env, logic [31:0] gain_init, logic [31:0] restarts);
    logic [31:0] stat_packets;
    logic [31:0] again;

    @(negedge env.pins.lock);
    repeat (SETTLE_CLOCKS + env.symbol_clocks() / 4) @(posedge env.pins.clk);
    $display("%s: reading status inside the soft reset at symbol %.2f", name, env.symbols_now());
    env.apb.read(STAT_PACKETS, stat_packets);

    // Returned to reset
    expect_value(env, "LOCK_STATE", LOCK_STATE, LOCK_STATE_RESET);
    expect_value(env, "FE_STATUS", FE_STATUS, (gain_init & AGC_INIT_AGC_GAIN_INIT_MASK) <<
                 FE_STATUS_AGC_GAIN_SHIFT);
    expect_value(env, "FE_CLIP_COUNT", FE_CLIP_COUNT, FE_CLIP_COUNT_RESET);
    expect_value(env, "ACQ_STATUS", ACQ_STATUS, ACQ_STATUS_RESET);
    expect_value(env, "FFT_OVERRUN", FFT_OVERRUN, FFT_OVERRUN_RESET);
    expect_value(env, "CHEST_STATUS", CHEST_STATUS, CHEST_STATUS_RESET);
    expect_value(env, "SDM_ERASED", SDM_ERASED, SDM_ERASED_RESET);
    expect_value(env, "BER_ERRORS", BER_ERRORS, BER_ERRORS_RESET);
    expect_value(env, "BER_BITS", BER_BITS, BER_BITS_RESET);
    expect_value(env, "OUTER_STATUS", OUTER_STATUS, OUTER_STATUS_RESET);
    expect_value(env, "PACKET_COUNT", PACKET_COUNT, PACKET_COUNT_RESET);
    expect_value(env, "CORRECTED_BYTES", CORRECTED_BYTES, CORRECTED_BYTES_RESET);
    expect_value(env, "CORRECTED_BITS", CORRECTED_BITS, CORRECTED_BITS_RESET);
    expect_value(env, "UNCORRECTABLE", UNCORRECTABLE, UNCORRECTABLE_RESET);
    expect_value(env, "DROP_COUNT", DROP_COUNT, DROP_COUNT_RESET);
    expect_value(env, "TPS_STATUS", TPS_STATUS, TPS_STATUS_RESET);
    expect_value(env, "TPS_BITS0", TPS_BITS0, TPS_BITS0_RESET);
    expect_value(env, "TPS_BITS1", TPS_BITS1, TPS_BITS1_RESET);
    expect_value(env, "TPS_BITS2", TPS_BITS2, TPS_BITS2_RESET);
    expect_value(env, "TPS_FRAMES", TPS_FRAMES, TPS_FRAMES_RESET);
    expect_value(env, "CAR_ERROR", CAR_ERROR, CAR_ERROR_RESET);
    expect_value(env, "CAR_INTEG", CAR_INTEG, CAR_INTEG_RESET);
    expect_value(env, "SAM_ERROR", SAM_ERROR, SAM_ERROR_RESET);
    expect_value(env, "SAM_INTEG", SAM_INTEG, SAM_INTEG_RESET);
    expect_value(env, "TIM_ERROR", TIM_ERROR, TIM_ERROR_RESET);
    expect_value(env, "TIM_INTEG", TIM_INTEG, TIM_INTEG_RESET);
    expect_value(env, "LOOP_STATUS", LOOP_STATUS, LOOP_STATUS_RESET);
    expect_value(env, "EXTENT", EXTENT, EXTENT_RESET);
    expect_value(env, "NCO_WORD", NCO_WORD, NCO_WORD_RESET);
    expect_value(env, "SFO_WORD", SFO_WORD, SFO_WORD_RESET);
    expect_value(env, "MER_SYMBOL", MER_SYMBOL, MER_SYMBOL_RESET);
    expect_value(env, "MER_AVERAGE", MER_AVERAGE, MER_AVERAGE_RESET);
    expect_value(env, "MER_SIGNAL", MER_SIGNAL, MER_SIGNAL_RESET);
    expect_value(env, "MER_ERROR", MER_ERROR, MER_ERROR_RESET);
    expect_value(env, "NOISE_VAR", NOISE_VAR, NOISE_VAR_RESET);
    expect_value(env, "MEAS_STATUS", MEAS_STATUS, MEAS_STATUS_RESET);

    // Kept through the flush, and no window ends inside it
    expect_value(env, "RESTART_COUNT", RESTART_COUNT, restarts);
    expect_value(env, "AGC_INIT", AGC_INIT, gain_init);
    if (stat_packets == 0) env.fail("STAT_PACKETS cleared by the soft reset");
    repeat (env.symbol_clocks()) @(posedge env.pins.clk);
    env.apb.read(STAT_PACKETS, again);
    if (again != stat_packets) begin
      env.fail($sformatf("STAT_PACKETS went from %0d to %0d inside the soft reset", stat_packets,
                         again));
    end
  endtask

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          done;
    logic [31:0] gain_init;
    logic [31:0] restarts;
    logic [31:0] value;

    env = new_env();
    env.build();
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(STAT_CFG, 8);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      env.wait_packets(MIN_PACKETS / 2, 40, done);
      env.apb.read(AGC_INIT, gain_init);
      env.apb.read(RESTART_COUNT, restarts);
      env.apb.read(MER_SYMBOL, value);
      if (!value[MER_SYMBOL_VALID_SHIFT]) env.fail("MER_SYMBOL not valid before the soft reset");
      fork
        check_hold(env, gain_init, restarts);
      join_none
      env.soft_reset(HOLD_SYMBOLS);
      env.wait_lock(LOCK_SYMBOLS, locked);
      if (locked) env.wait_packets(MIN_PACKETS, 60, done);
    end
    env.finish(MIN_PACKETS);
  endtask
endclass
