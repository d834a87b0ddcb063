// =============================================================================
// test.svh : relock from a long SYNC with a count of its own
// =============================================================================

// With need_frame 1 and a TPS sync word that never comes, the state waits in
// SYNC and counts windows. Once the count is past TO_LOOP, a carrier step
// drops the carrier lock. The relock begins in SYNC, so LOOP counts TO_LOOP
// afresh from the dropout and must relock into FILL without a restart
// (interface specification, section 8.3).
class top_2k_relock_timeout extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS  = 150;
  localparam int unsigned MIN_PACKETS   = 24;
  localparam int unsigned SHORT_LOOP    = 40;
  localparam int unsigned SYNC_TIMEOUT  = 150;
  localparam real         STEP_AT       = 50.0;
  localparam real         OFFSET_STEP   = 0.04;
  localparam logic [15:0] FOREIGN_WORD  = 16'h1234;
  localparam real         CN_DB         = 30.0;

  carrier_step_stage step;

  function new();
    super.new("top_2k_relock_timeout");
    watchdog_cycles = 64'd48_000_000;
  endfunction

  local task automatic wait_state(cdm_top_env env, int unsigned wanted, real limit_symbols,
                                  output real seen);
    logic [2:0] state;
    bit         lock;
    real        limit = env.symbols_now() + limit_symbols;
    seen = -1.0;
    while (env.symbols_now() < limit) begin
      repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      env.poll_state(state, lock);
      if (int'(state) == wanted) begin
        seen = env.symbols_now();
        return;
      end
    end
  endtask

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          done;
    logic [31:0] restarts;
    logic [31:0] value;
    logic  [2:0] state;
    bit          lock;
    real         sync_at;
    real         loop_at;
    real         fill_at    = -1.0;
    real         restart_at = -1.0;

    env = new_env();
    env.build();
    step = new(env.config_h.nu());
    env.source.channel.stages.push_back(step);
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(TPS_SYNC, 32'(FOREIGN_WORD));
    env.firmware.add_write(TO_SYNC, SYNC_TIMEOUT);
    env.firmware.add_write(LOCK_CFG, LOCK_CFG_RESET | LOCK_CFG_NEED_FRAME_MASK);
    env.start();

    // Waiting in SYNC for a frame sync that never comes
    wait_state(env, LOCK_STATE_SYNC, LOCK_SYMBOLS, sync_at);
    if (sync_at < 0.0) begin
      env.fail("SYNC not reached");
      env.finish(0, 1'b0);
      return;
    end
    env.apb.write(TO_LOOP, SHORT_LOOP);
    env.apb.read(RESTART_COUNT, restarts);
    repeat (int'((sync_at + STEP_AT - env.symbols_now()) * env.symbol_clocks()))
      @(posedge env.pins.clk);
    env.poll_state(state, lock);
    if (int'(state) != LOCK_STATE_SYNC) begin
      env.fail($sformatf("state %s before the carrier step", state_name(state)));
    end
    env.allow_lock_loss("carrier step");
    step.offset = OFFSET_STEP;
    env.scoreboard.allow_gap();
    $display("%s: carrier step %.2f spacings %.2f symbols after SYNC was entered", name,
             OFFSET_STEP, env.symbols_now() - sync_at);

    // Relock into LOOP with the SYNC count above TO_LOOP, then on into FILL
    wait_state(env, LOCK_STATE_LOOP, 8.0, loop_at);
    if (loop_at < 0.0) begin
      env.fail("no relock into LOOP after the carrier step");
    end else begin
      if (loop_at - sync_at <= real'(SHORT_LOOP) + 1.0) begin
        env.fail($sformatf("LOOP entered %.2f symbols after SYNC, not past TO_LOOP %0d",
                           loop_at - sync_at, SHORT_LOOP));
      end
      while (env.symbols_now() < loop_at + real'(SHORT_LOOP) + 2.0) begin
        repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
        env.poll_state(state, lock);
        if (int'(state) == LOCK_STATE_AGC || int'(state) == LOCK_STATE_CP_SEARCH) begin
          restart_at = env.symbols_now();
          break;
        end
        if (int'(state) >= LOCK_STATE_FILL) begin
          fill_at = env.symbols_now();
          break;
        end
      end
      $display("METRIC %s relock_after_loop_symbols %.2f sync_count_at_loop %.1f", name,
               (fill_at < 0.0) ? -1.0 : fill_at - loop_at, loop_at - sync_at);
      if (restart_at >= 0.0) begin
        env.fail($sformatf("restart %.2f symbols after LOOP was entered from SYNC",
                           restart_at - loop_at));
      end else if (fill_at < 0.0) begin
        env.fail($sformatf("LOOP not left within TO_LOOP %0d windows of the dropout", SHORT_LOOP));
      end
      env.apb.read(RESTART_COUNT, value);
      if (value != restarts) begin
        env.fail($sformatf("RESTART_COUNT %0d, %0d before", value, restarts));
      end
    end

    // Lock again without frame sync
    env.scoreboard.allow_gap();
    env.apb.write(TO_LOOP, TO_LOOP_RESET);
    env.apb.write(LOCK_CFG, LOCK_CFG_RESET);
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, 60, done);
    env.finish(MIN_PACKETS);
  endtask
endclass
