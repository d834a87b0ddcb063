// =============================================================================
// test.svh : mode and guard change with no retune, auto mode relocks
// =============================================================================

class top_2k_auto_mode extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned RELOCK_SYMBOLS = 100;
  localparam int unsigned MIN_PACKETS = 12;
  localparam int unsigned NEW_PACKETS = 24;

  function new();
    super.new("top_2k_auto_mode");
    watchdog_cycles = 64'd48_000_000;
  endfunction

  // Packets decoded from symbols that straddle the change may be flagged
  task body();
    cdm_top_env   env;
    cdm_tx_config next;
    bit           locked;
    bit           done;

    env = new_env();
    env.build();
    env.firmware.auto_mode = 1'b1;
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, 40, done);
    if (locked && done) begin
      next = new(env.config_h.tables);
      next.mode = MODE_8K;
      next.guard = GUARD_1_16;
      next.payload_seed = 91;
      change_multiplex(env, next, 1'b0, RELOCK_SYMBOLS, locked, 1'b1);
      if (locked) env.wait_packets(NEW_PACKETS, 40, done);
      if (env.scoreboard.next_tx != null) env.fail("no packet of the new multiplex delivered");
      $display("METRIC %s relock %0d packets %0d", name, env.lock_symbol,
               env.scoreboard.since_gap);
    end
    env.finish(MIN_PACKETS, 1'b0);
  endtask
endclass
