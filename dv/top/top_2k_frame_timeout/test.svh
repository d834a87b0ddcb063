// =============================================================================
// test.svh : need_frame set while locked without TPS frame sync
// =============================================================================

// TPS_SYNC holds a word that the transmitter never sends, so frame sync never
// comes. Locked with need_frame 0, TO_SYNC is lowered and need_frame set. The
// state must go back to SYNC at once, count every FFT window from the fall of
// o_lock, and restart on the TO_SYNC-th window start. The test
// then clears need_frame, and the block must lock again.
class top_2k_frame_timeout extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS    = 150;
  localparam int unsigned MIN_PACKETS     = 24;
  localparam int unsigned TIMEOUT_WINDOWS = 20;
  localparam logic [15:0] FOREIGN_WORD    = 16'h1234;
  localparam real         EARLY_LIMIT     = 18.8;
  localparam real         LATE_LIMIT      = 20.6;
  localparam real         CN_DB           = 30.0;

  function new();
    super.new("top_2k_frame_timeout");
    watchdog_cycles = 64'd40_000_000;
  endfunction

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          done;
    logic [31:0] value;
    logic [31:0] restarts;
    logic  [2:0] state;
    bit          lock;
    real         written;
    real         restarted = -1.0;

    env = new_env();
    env.build();
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(TPS_SYNC, 32'(FOREIGN_WORD));
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (!locked) begin
      env.finish(MIN_PACKETS);
      return;
    end
    env.wait_packets(MIN_PACKETS / 2, 40, done);
    env.apb.read(TPS_STATUS, value);
    if (value[TPS_STATUS_FRAME_SYNC_SHIFT]) env.fail("frame sync on a foreign sync word");
    env.apb.read(RESTART_COUNT, restarts);

    // Frame sync required while locked
    env.apb.write(TO_SYNC, TIMEOUT_WINDOWS);
    env.allow_lock_loss("need_frame set without frame sync");
    env.apb.write(LOCK_CFG, LOCK_CFG_RESET | LOCK_CFG_NEED_FRAME_MASK);
    written = env.symbols_now();
    env.scoreboard.allow_gap();
    env.poll_state(state, lock);
    if (int'(state) != LOCK_STATE_SYNC || lock) begin
      env.fail($sformatf("state %s after need_frame was set without frame sync", state_name(
               state)));
    end

    // Restart on the TO_SYNC-th window
    while (env.symbols_now() < written + 2.0 * LATE_LIMIT) begin
      repeat (env.symbol_clocks() / 16) @(posedge env.pins.clk);
      env.poll_state(state, lock);
      if (int'(state) == LOCK_STATE_AGC || int'(state) == LOCK_STATE_CP_SEARCH) begin
        restarted = env.symbols_now() - written;
        break;
      end
      if (int'(state) != LOCK_STATE_SYNC) begin
        env.fail($sformatf("state %s while waiting for the SYNC timeout", state_name(state)));
        break;
      end
    end
    $display("METRIC %s restart_symbols %.2f", name, restarted);
    if (restarted < EARLY_LIMIT || restarted > LATE_LIMIT) begin
      env.fail($sformatf("restart %.2f symbols after need_frame, expected the window %0d", restarted,
                         TIMEOUT_WINDOWS));
    end
    env.apb.read(RESTART_COUNT, value);
    if (value != restarts + 1) begin
      env.fail($sformatf("RESTART_COUNT %0d after the timeout, %0d before", value, restarts));
    end
    // Lock again without frame sync
    env.scoreboard.allow_gap();
    env.apb.write(LOCK_CFG, LOCK_CFG_RESET);
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, 60, done);
    env.finish(MIN_PACKETS);
  endtask
endclass
