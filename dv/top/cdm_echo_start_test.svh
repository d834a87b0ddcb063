// =============================================================================
// cdm_echo_start_test.svh : acquisition through a fractional echo at a start timing
// =============================================================================

// 64-QAM 2/3 at guard 1/4 through a 0 dB echo whose delay and phase need not
// be whole, with the transmission starting at a chosen symbol and the first
// ADC sample at a chosen baseband time into it. Lock must come within
// lock_limit symbols of reset and hold, and once o_lock has risen no packet
// may be flagged. The state, EXTENT and first packet are printed either way.
// With record_cells the equalized cells of every symbol from the rise of
// o_lock to the end of the hold go to cells.txt, for check.py to judge
// against the transmitted cells, and no decoded bit may be wrong after lock.
class cdm_echo_start_test extends cdm_top_test;
  localparam int unsigned HOLD_SYMBOLS = 30;
  localparam int unsigned PACKETS      = 24;
  localparam int unsigned REPORT_EVERY = 4;

  mode_e                  mode               = MODE_2K;
  const_e                 constellation      = CONST_64QAM;
  rate_e                  rate               = RATE_2_3;
  real                    cn_db              = -1.0;
  real                    echo_delay;
  real                    echo_phase_rad;
  int unsigned            first_symbol       = 0;
  real                    lead_samples       = 0.0;

  // Register writes after the set-up, in order
  int unsigned            extra_address[$];
  logic [31:0]            extra_value[$];

  // Limits, in symbols from reset
  real                    lock_limit         = 140.0;
  real                    first_packet_limit = -1.0;

  // Equalized cells after lock
  bit                     record_cells       = 1'b0;

  local cdm_top_env       env;
  local logic       [2:0] last_state         = 3'd0;

  function new(string name);
    super.new(name);
  endfunction

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  local task automatic read_extent(output logic [31:0] extent);
    env.firmware.read_register(EXTENT, extent);
  endtask

  // Each new lock state with its symbol, and EXTENT every few symbols
  local task automatic watch_state();
    logic [31:0] extent;
    logic  [2:0] state;
    bit          lock;
    int unsigned quarter = 0;
    forever begin
      repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
      env.firmware.lock_state(state, lock);
      if (state != last_state) begin
        $display("%s: %s at symbol %.2f", name, state_name(state), env.symbols_now());
        last_state = state;
      end
      quarter++;
      if (quarter % (4 * REPORT_EVERY) == 0) begin
        read_extent(extent);
        $display("%s: symbol %.1f EXTENT valid %0d span %0d centre %0d, %s, o_lock %0d", name,
                 env.symbols_now(), extent[EXTENT_VALID_SHIFT], extent[EXTENT_SPAN_SHIFT+:13],
                 extent[EXTENT_CENTRE_SHIFT+:14], state_name(state), lock);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Equalized cells after lock
  // ---------------------------------------------------------------------------
  local task automatic open_cells(output int unsigned measured, output int unsigned unmatched,
                                  output longint bit_errors);
    measured = (mer_monitor_h == null) ? 0 : mer_monitor_h.measured();
    unmatched = (mer_monitor_h == null) ? 0 : mer_monitor_h.unmatched;
    bit_errors = (bit_checker_h == null) ? 0 : bit_checker_h.bit_errors;
    cells_file = $fopen({env.outdir, "/cells.txt"}, "w");
    if (cells_file == 0) env.fail("cannot open cells.txt");
  endtask

  // Every symbol that reached the equalizer after lock must have been matched
  // and written, so that check.py judges all of them
  local task automatic close_cells(int unsigned measured, int unsigned unmatched,
                                   longint bit_errors);
    int unsigned written = (mer_monitor_h == null) ? 0 : mer_monitor_h.measured() - measured;
    longint      wrong = (bit_checker_h == null) ? 0 : bit_checker_h.bit_errors - bit_errors;
    if (cells_file != 0) $fclose(cells_file);
    cells_file = 0;
    if (mer_monitor_h == null || bit_checker_h == null) begin
      env.fail("no MER monitor or bit checker");
      return;
    end
    $display("METRIC %s cells %0d symbols after lock, worst %.2f dB weighted by CSI, %0d unmatched, decoded bit errors %0d of %0d",
             name, written, mer_monitor_h.worst_symbol_db(measured, mer_monitor_h.measured() - 1),
             mer_monitor_h.unmatched - unmatched, wrong, bit_checker_h.bits_checked);
    if (written + 2 < HOLD_SYMBOLS) begin
      env.fail($sformatf("%0d equalized symbols measured in the %0d after lock", written,
                         HOLD_SYMBOLS));
    end
    if (mer_monitor_h.unmatched != unmatched) begin
      env.fail($sformatf("%0d equalized symbols after lock match no transmitted symbol",
                         mer_monitor_h.unmatched - unmatched));
    end
    if (wrong != 0) env.fail($sformatf("%0d decoded bits wrong after lock", wrong));
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  task body();
    real         first_packet = -1.0;
    real         lock_at = -1.0;
    real         lost_at;
    bit          unlocked;
    int unsigned flagged_at_lock;
    logic  [2:0] state;
    bit          lock;
    logic [31:0] extent;
    int unsigned measured_at_lock;
    int unsigned unmatched_at_lock;
    longint      bit_errors_at_lock;

    env = new_env();
    env.config_h.mode = mode;
    env.config_h.guard = GUARD_1_4;
    env.config_h.constellation = constellation;
    env.config_h.rate = rate;
    env.config_h.skip_samples = first_symbol * (env.config_h.nu() + env.config_h.ng());
    env.build();
    env.source.lead_time = lead_samples;
    env.source.channel.add_fractional_echo(echo_delay, 1.0, echo_phase_rad);
    if (cn_db > 0.0) env.source.channel.add_noise(cn_db, env.seed * 7 + 3);
    foreach (extra_address[i]) env.firmware.add_write(extra_address[i], extra_value[i]);
    watchdog_cycles = longint'($ceil(lock_limit) + HOLD_SYMBOLS + 40) * env.symbol_clocks();
    env.start();
    $display("%s: echo %s, first symbol %0d, first ADC sample %.2f samples into the signal",
             name, env.source.channel.fractional.describe(), first_symbol, lead_samples);
    fork
      watch_state();
    join_none
    if (record_cells) begin
      fork
        begin
          while (env.pins.lock !== 1'b1) @(posedge env.pins.clk);
          open_cells(measured_at_lock, unmatched_at_lock, bit_errors_at_lock);
        end
      join_none
    end

    // Lock, with the first correct packet timed on the way
    while (env.symbols_now() < lock_limit && lock_at < 0.0) begin
      repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      if (first_packet < 0.0 && env.scoreboard.correct > 0) first_packet = env.symbols_now();
      if (env.pins.lock === 1'b1) begin
        env.poll_state(state, lock);
        if (lock) lock_at = env.symbols_now();
      end
    end
    flagged_at_lock = env.scoreboard.flagged;
    read_extent(extent);
    env.poll_state(state, lock);
    $display("METRIC %s lock %s, %s, EXTENT.span %0d valid %0d, first correct packet %s", name,
             (lock_at < 0.0) ? "none" : $sformatf("at symbol %.1f", lock_at), state_name(state),
             extent[EXTENT_SPAN_SHIFT+:13], extent[EXTENT_VALID_SHIFT],
             (first_packet < 0.0) ? "none" : $sformatf("at symbol %.1f", first_packet));
    if (lock_at < 0.0) begin
      env.fail($sformatf("no lock within %.0f symbols of reset, in %s", lock_limit,
                         state_name(state)));
      env.report_progress();
    end else begin
      env.lock_symbol = int'(lock_at);
      env.check_lock_interrupt();

      // A first packet that came with the rise of o_lock
      while (first_packet < 0.0 && env.symbols_now() < lock_at + 4.0) begin
        repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
        if (env.scoreboard.correct > 0) first_packet = env.symbols_now();
      end
      $display("METRIC %s first_correct_packet %.1f symbols after reset, limit %s", name,
               first_packet,
               (first_packet_limit > 0.0) ? $sformatf("%.0f", first_packet_limit) : "none");
      if (first_packet < 0.0) env.fail("no correct packet after lock");
      else if (first_packet_limit > 0.0 && first_packet > first_packet_limit) begin
        env.fail($sformatf("first correct packet at symbol %.1f, limit %.0f", first_packet,
                           first_packet_limit));
      end

      wait_unlock(env, lock_at + HOLD_SYMBOLS, unlocked, lost_at);
      $display("METRIC %s hold %.1f symbols from lock at %.1f, limit %0d%s", name,
               (unlocked ? lost_at : env.symbols_now()) - lock_at, lock_at, HOLD_SYMBOLS,
               unlocked ? ", lock lost" : "");
      if (unlocked) env.fail($sformatf("lock lost at symbol %.1f", lost_at));
      if (record_cells) close_cells(measured_at_lock, unmatched_at_lock, bit_errors_at_lock);
      env.finish_hold();
      $display("METRIC %s flagged_after_lock %0d of %0d packets", name,
               env.scoreboard.flagged - flagged_at_lock, env.scoreboard.delivered);
      if (env.scoreboard.flagged != flagged_at_lock) begin
        env.fail($sformatf("%0d packets flagged after lock at symbol %.1f",
                           env.scoreboard.flagged - flagged_at_lock, lock_at));
      end
    end
    env.finish(PACKETS, 1'b0);
  endtask
endclass
