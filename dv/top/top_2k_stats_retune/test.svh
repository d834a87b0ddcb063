// =============================================================================
// test.svh : statistics window discarded by a retune in mid-window
// =============================================================================

// A retune three symbols into a window of eight must discard that window.
// STAT_* keep the last completed window, and the next stat_done comes with
// the eighth FFT window start after the flush. The first window start after
// the retune is found from the NCO word, which the tracking unit sends at the
// end of the first window and which the carrier offset makes non-zero.
class top_2k_stats_retune extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS   = 150;
  localparam int unsigned MIN_PACKETS    = 24;
  localparam int unsigned WINDOW_SYMBOLS = 8;
  localparam real         INTO_WINDOW    = 3.0;
  localparam real         OFFSET         = 0.3;
  localparam real         CN_DB          = 30.0;
  localparam real         EARLY_LIMIT    = 6.5;
  localparam real         LATE_LIMIT     = 7.6;

  function new();
    super.new("top_2k_stats_retune");
    watchdog_cycles = 64'd40_000_000;
  endfunction

  local task automatic wait_stat_done(cdm_top_env env, real limit_symbols, output real seen);
    logic [31:0] value;
    real         begin_at = env.symbols_now();
    seen = -1.0;
    while (env.symbols_now() < begin_at + limit_symbols) begin
      repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      env.apb.read(IRQ_RAW, value);
      if (value[IRQ_RAW_STAT_DONE_SHIFT]) begin
        seen = env.symbols_now();
        return;
      end
    end
  endtask

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          done;
    logic [31:0] value;
    logic [31:0] kept;
    real         seen;
    real         first_end = -1.0;
    real         first_start;
    real         limit;
    real         window_period;

    env = new_env();
    env.build();
    env.source.channel.add_carrier_offset(OFFSET);
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(STAT_CFG, WINDOW_SYMBOLS);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (!locked) begin
      env.finish(MIN_PACKETS);
      return;
    end

    // Align to a window end, then retune inside the next window
    env.apb.write(IRQ_STATUS, IRQ_STATUS_STAT_DONE_MASK);
    wait_stat_done(env, WINDOW_SYMBOLS + 2, seen);
    if (seen < 0.0) begin
      env.fail("no stat_done while locked");
      env.finish(MIN_PACKETS);
      return;
    end
    env.apb.write(IRQ_STATUS, IRQ_STATUS_STAT_DONE_MASK);
    env.apb.read(STAT_PACKETS, kept);
    if (kept == 0) env.fail("STAT_PACKETS 0 in a locked window");
    repeat (int'(INTO_WINDOW * env.symbol_clocks())) @(posedge env.pins.clk);
    env.retune();

    // First window end after the retune
    limit = env.symbols_now() + 40.0;
    while (env.symbols_now() < limit) begin
      repeat (env.symbol_clocks() / 32) @(posedge env.pins.clk);
      env.apb.read(NCO_WORD, value);
      if (value != 0) begin
        first_end = env.symbols_now();
        break;
      end
    end
    if (first_end < 0.0) begin
      env.fail("NCO_WORD still 0 40 symbols after the retune");
      env.finish(MIN_PACKETS);
      return;
    end
    window_period = real'(env.config_h.nu()) / real'(env.config_h.nu() + env.config_h.ng());
    first_start = first_end - window_period;
    $display("%s: first window after the retune starts near symbol %.2f", name, first_start);

    // Nothing latched before the eighth window start
    env.apb.read(STAT_PACKETS, value);
    if (value != kept) begin
      env.fail($sformatf("STAT_PACKETS %0d after the retune, the completed window held %0d", value,
                         kept));
    end
    env.apb.read(IRQ_RAW, value);
    if (value[IRQ_RAW_STAT_DONE_SHIFT]) env.fail("stat_done raised before the first window ended");
    wait_stat_done(env, LATE_LIMIT + 2.0, seen);
    if (seen >= 0.0) begin
      $display("METRIC %s stat_done_after_first_window %.2f", name, seen - first_start);
    end
    if (seen < 0.0 || seen - first_start > LATE_LIMIT) begin
      env.fail($sformatf("no stat_done within %.1f symbols of the first window after the retune",
                         LATE_LIMIT));
    end else if (seen - first_start < EARLY_LIMIT) begin
      env.fail($sformatf("stat_done %.2f symbols after the first window start, too early",
                         seen - first_start));
    end else begin
      env.apb.read(STAT_PACKETS, value);
      $display("%s: STAT_PACKETS %0d before the retune, %0d after", name, kept, value);
    end

    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, 60, done);
    env.finish(MIN_PACKETS);
  endtask
endclass
