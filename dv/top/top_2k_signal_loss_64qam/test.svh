// =============================================================================
// test.svh : 12 symbols of ADC zeros while locked, 2K 64-QAM 7/8
// =============================================================================

// The channel is clean, and the fade takes the signal to exactly 0 at the
// ADC. Packets decoded from the lost symbols must be flagged or left out,
// never delivered unflagged and wrong, and the block must lock again and
// deliver correct packets once the signal is back.
//
// The relock is bounded in two steps. A relock that begins in SYNC or LOCKED
// ends in LOCKED or a restart within max(TO_LOOP, TO_FILL, TO_SYNC) windows
// of the fall of o_lock (interface specification, section 8.3), and after a
// restart the first correct packet must come within the 140 symbols that the
// acquisition target gives from reset. Both are counted from the return of
// the signal, because no window of the lost symbols can end a relock.
class top_2k_signal_loss_64qam extends cdm_mode_test;
  localparam int unsigned LOSS_SYMBOLS = 12;
  localparam int unsigned LOSS_DELAY = 2;
  localparam int unsigned PARKED_SYMBOL = 1_000_000;
  localparam int unsigned ACQUISITION_SYMBOLS = 140;
  localparam int unsigned AFTER_PACKETS = 48;
  localparam int unsigned AFTER_SYMBOLS = 60;

  local longint zero_run;
  local longint longest_zero_run;

  function new();
    super.new("top_2k_signal_loss_64qam");
    mode = MODE_2K;
    guard = GUARD_1_32;
    bandwidth = BW_8MHZ;
    constellation = CONST_64QAM;
    rate = RATE_7_8;
    min_packets = 48;
    lock_symbols = 150;
    packet_symbols = 60;
    zero_run = 0;
    longest_zero_run = 0;
  endfunction

  // Longest run of ADC words at 0, to show the loss as the block saw it
  local task automatic watch_adc();
    forever begin
      @(posedge pins.clk);
      if (pins.adc_valid !== 1'b1) continue;
      if (pins.adc_data === '0) begin
        zero_run++;
        if (zero_run > longest_zero_run) longest_zero_run = zero_run;
      end else begin
        zero_run = 0;
      end
    end
  endtask

  local function int unsigned largest(int unsigned a, int unsigned b, int unsigned c);
    int unsigned value = (a > b) ? a : b;
    return (value > c) ? value : c;
  endfunction

  task body();
    bit          locked;
    bit          done;
    bit          lock;
    logic [ 2:0] state;
    logic [31:0] value;
    int unsigned loss_start;
    int unsigned relock_windows;
    int unsigned restarts_before;
    int unsigned restarts;
    int unsigned flagged_before;
    int unsigned correct_before;
    longint      bit_errors_before;
    longint      bit_errors_after;
    longint      bits_after;
    real         returned_at;
    real         fell_at = -1.0;
    real         relocked_at = -1.0;
    real         first_correct_at = -1.0;
    real         limit;

    env = new_env();
    configure(env.config_h);
    env.build();
    env.source.channel.add_fade(PARKED_SYMBOL, LOSS_SYMBOLS);
    relock_windows = largest(env.apb.programmed(TO_LOOP, TO_LOOP_RESET),
                             env.apb.programmed(TO_FILL, TO_FILL_RESET),
                             env.apb.programmed(TO_SYNC, TO_SYNC_RESET));
    watchdog_cycles = longint'(lock_symbols + packet_symbols + LOSS_SYMBOLS + relock_windows +
                               ACQUISITION_SYMBOLS + AFTER_SYMBOLS + 40) * env.symbol_clocks();
    env.start();
    fork
      watch_adc();
    join_none

    // Clean traffic first
    env.wait_lock(lock_symbols, locked);
    if (locked) env.wait_packets(min_packets, packet_symbols, done);
    if (!locked || !done) begin
      env.finish(min_packets);
      return;
    end
    if (env.scoreboard.flagged != 0) begin
      env.fail($sformatf("%0d packets flagged before the loss", env.scoreboard.flagged));
    end
    bit_errors_before = (bit_checker_h == null) ? -1 : bit_checker_h.bit_errors;
    if (bit_errors_before != 0) begin
      env.fail($sformatf("%0d decoded bits wrong before the loss", bit_errors_before));
    end

    // Signal gone for whole symbols
    loss_start = env.source.tx.symbol_count + LOSS_DELAY;
    env.source.channel.move_fade(loss_start, LOSS_SYMBOLS);
    env.firmware.read_register(RESTART_COUNT, value);
    restarts_before = value;
    env.allow_lock_loss("signal loss");
    $display("%s: ADC at 0 for transmitted symbols %0d to %0d, from symbol %.1f", name,
             loss_start, loss_start + LOSS_SYMBOLS - 1, env.symbols_now());

    // Packets of the lost symbols may be left out, so the scoreboard allows a
    // forward jump until o_lock is back. Order is still checked.
    while (env.source.tx.symbol_count < loss_start + LOSS_SYMBOLS + LOSS_DELAY) begin
      repeat (env.symbol_clocks() / 8) @(posedge pins.clk);
      env.scoreboard.allow_gap();
      env.poll_state(state, lock);
      if (!lock && fell_at < 0.0) fell_at = env.symbols_now();
    end
    returned_at = env.symbols_now();
    $display("%s: signal back at symbol %.1f, longest run of ADC zeros %0d samples (%.2f symbols)",
             name, returned_at, longest_zero_run,
             real'(longest_zero_run) / env.source.samples_per_symbols(1));

    // Relock and first correct packet after the return
    limit = returned_at + relock_windows + ACQUISITION_SYMBOLS;
    correct_before = env.scoreboard.correct;
    flagged_before = env.scoreboard.flagged;
    while (env.symbols_now() < limit && first_correct_at < 0.0) begin
      env.scoreboard.allow_gap();
      repeat (env.symbol_clocks() / 8) @(posedge pins.clk);
      env.poll_state(state, lock);
      if (!lock) begin
        if (fell_at < 0.0) fell_at = env.symbols_now();
        relocked_at = -1.0;
      end else begin
        if (relocked_at < 0.0) relocked_at = env.symbols_now();
        if (env.scoreboard.correct != correct_before) first_correct_at = env.symbols_now();
      end
    end
    env.firmware.read_register(RESTART_COUNT, value);
    restarts = value - restarts_before;
    $display("%s: o_lock fell at %.1f, rose at %.1f, first correct packet at %.1f, %0d restarts, %0d flagged since the return",
             name, fell_at, relocked_at, first_correct_at, restarts,
             env.scoreboard.flagged - flagged_before);
    if (first_correct_at < 0.0) begin
      env.fail($sformatf("no correct packet with o_lock high within %0d symbols of the return",
                         relock_windows + ACQUISITION_SYMBOLS));
    end

    // Clean traffic again, with nothing flagged and no bit wrong
    if (first_correct_at >= 0.0) begin
      flagged_before = env.scoreboard.flagged;
      bit_errors_after = (bit_checker_h == null) ? 0 : bit_checker_h.bit_errors;
      bits_after = (bit_checker_h == null) ? 0 : bit_checker_h.bits_checked;
      env.wait_packets(AFTER_PACKETS, AFTER_SYMBOLS, done);
      if (env.scoreboard.flagged != flagged_before) begin
        env.fail($sformatf("%0d packets flagged after the relock",
                           env.scoreboard.flagged - flagged_before));
      end
      if (bit_checker_h == null || bit_checker_h.bits_checked == bits_after) begin
        env.fail("no decoded bit checked after the relock");
      end else if (bit_checker_h.bit_errors != bit_errors_after) begin
        env.fail($sformatf("%0d decoded bits wrong after the relock",
                           bit_checker_h.bit_errors - bit_errors_after));
      end
    end
    $display("METRIC %s loss_symbols %0d zero_samples %0d fell %.1f returned %.1f relocked %.1f first_correct %.1f restarts %0d",
             name, LOSS_SYMBOLS, longest_zero_run, fell_at, returned_at, relocked_at,
             first_correct_at, restarts);
    env.finish(2 * min_packets, 1'b0);
  endtask
endclass
