// =============================================================================
// test.svh : averaging and statistics windows cut short by firmware
// =============================================================================

// Both windows are opened long, then lowered below the count already reached
// while locked. The statistics window must end at the next FFT window start,
// and the MER average, whose length is compared live, at the next measured
// symbol, because the window is then already full.
class top_2k_window_lower extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS    = 150;
  localparam int unsigned MIN_PACKETS     = 24;
  localparam int unsigned LONG_STAT       = 1000;
  localparam int unsigned SHORT_STAT      = 4;
  localparam int unsigned LONG_AVERAGE    = 8;
  localparam int unsigned SETTLE_SYMBOLS  = 12;
  localparam real         STAT_LIMIT      = 1.5;
  localparam real         AVERAGE_LIMIT   = 3.0;
  localparam real         CN_DB           = 30.0;

  function new();
    super.new("top_2k_window_lower");
    watchdog_cycles = 64'd30_000_000;
  endfunction

  local function logic [31:0] mer_config(int unsigned average_log2);
    logic [31:0] value = MER_CFG_RESET;
    value[MER_CFG_AVG_LOG2_SHIFT+:4] = 4'(average_log2);
    return value;
  endfunction

  // Polls a bit of a register every eighth of a symbol and returns the
  // symbols it took, or -1 past the limit
  local task automatic wait_bit(cdm_top_env env, int unsigned address, int unsigned shift,
                                real limit_symbols, output real taken);
    logic [31:0] value;
    real         begin_at = env.symbols_now();
    taken = -1.0;
    while (env.symbols_now() < begin_at + limit_symbols) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.apb.read(address, value);
      if (value[shift]) begin
        taken = env.symbols_now() - begin_at;
        return;
      end
    end
  endtask

  local task automatic lower_statistics(cdm_top_env env);
    logic [31:0] value;
    real         taken;

    env.apb.read(IRQ_RAW, value);
    if (value[IRQ_RAW_STAT_DONE_SHIFT]) begin
      env.fail($sformatf("stat_done raised within a window of %0d symbols", LONG_STAT));
    end
    env.apb.write(IRQ_STATUS, IRQ_STATUS_STAT_DONE_MASK);
    env.apb.write(STAT_CFG, SHORT_STAT);
    $display("%s: STAT_CFG.symbols lowered to %0d at symbol %.2f", name, SHORT_STAT,
             env.symbols_now());

    // Window cut at the next FFT window start
    wait_bit(env, IRQ_RAW, IRQ_RAW_STAT_DONE_SHIFT, 2.0 * STAT_LIMIT, taken);
    $display("METRIC %s stat_cut_symbols %.2f", name, taken);
    if (taken < 0.0 || taken > STAT_LIMIT) begin
      env.fail($sformatf("statistics window not ended %.1f symbols after STAT_CFG was lowered",
                         STAT_LIMIT));
      return;
    end

    // The next window runs its own length
    env.apb.write(IRQ_STATUS, IRQ_STATUS_STAT_DONE_MASK);
    wait_bit(env, IRQ_RAW, IRQ_RAW_STAT_DONE_SHIFT, SHORT_STAT + 2.0, taken);
    $display("METRIC %s stat_next_symbols %.2f", name, taken);
    if (taken < SHORT_STAT - 1.0 || taken > SHORT_STAT + 0.5) begin
      env.fail($sformatf("window after the cut ended after %.2f symbols, expected %0d", taken,
                         SHORT_STAT));
    end
  endtask

  local task automatic lower_average(cdm_top_env env);
    logic [31:0] value;
    real         taken;

    env.apb.read(MER_AVERAGE, value);
    if (value[MER_AVERAGE_VALID_SHIFT]) begin
      env.fail($sformatf("MER_AVERAGE valid before %0d measured symbols", 1 << LONG_AVERAGE));
    end
    env.apb.read(MER_SYMBOL, value);
    if (!value[MER_SYMBOL_VALID_SHIFT]) env.fail("MER_SYMBOL not valid while locked");
    env.apb.write(MER_CFG, mer_config(0));
    $display("%s: MER_CFG.avg_log2 lowered to 0 at symbol %.2f", name, env.symbols_now());

    wait_bit(env, MER_AVERAGE, MER_AVERAGE_VALID_SHIFT, 4.0 * AVERAGE_LIMIT, taken);
    $display("METRIC %s average_cut_symbols %.2f", name, taken);
    if (taken < 0.0 || taken > AVERAGE_LIMIT) begin
      env.fail($sformatf("MER_AVERAGE not valid %.1f symbols after avg_log2 was lowered to 0",
                         AVERAGE_LIMIT));
    end
  endtask

  task body();
    cdm_top_env env;
    bit         locked;
    bit         done;

    env = new_env();
    env.build();
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(STAT_CFG, LONG_STAT);
    env.firmware.add_write(MER_CFG, mer_config(LONG_AVERAGE));
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      repeat (SETTLE_SYMBOLS * env.symbol_clocks()) @(posedge env.pins.clk);
      lower_statistics(env);
      lower_average(env);
      env.wait_packets(MIN_PACKETS, 60, done);
    end
    env.finish(MIN_PACKETS);
  endtask
endclass
