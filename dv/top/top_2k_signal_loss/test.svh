// =============================================================================
// test.svh : signal lost and back, timeouts restart acquisition
// =============================================================================

class top_2k_signal_loss extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned PACKET_SYMBOLS = 40;
  localparam int unsigned MIN_PACKETS = 24;
  localparam int unsigned LOSS_START = 90;
  localparam int unsigned LOSS_SYMBOLS = 100;
  localparam int unsigned TIMEOUT = 40;
  localparam int unsigned LOOP_TIMEOUT = 64;
  localparam real CN_DB = 20.0;

  function new();
    super.new("top_2k_signal_loss");
    watchdog_cycles = 64'd40_000_000;
  endfunction

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          unlocked;
    bit          done;
    real         lost_at;
    logic [31:0] value;
    logic [31:0] restarts;

    env = new_env();
    env.build();
    env.source.channel.add_fade(LOSS_START, LOSS_SYMBOLS);
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);

    // Timeouts above the 13 symbols of the cyclic-prefix search, short enough
    // that noise alone restarts acquisition during the loss. LOOP gets more,
    // because the first window move waits for TIM_CFG.hold profiles and the
    // loops lock 41 to 45 symbols after LOOP is entered.
    env.firmware.add_write(TO_AGC, TIMEOUT);
    env.firmware.add_write(TO_CP, TIMEOUT);
    env.firmware.add_write(TO_INT, TIMEOUT);
    env.firmware.add_write(TO_LOOP, LOOP_TIMEOUT);
    env.firmware.add_write(TO_FILL, TIMEOUT);
    env.firmware.add_write(TO_SYNC, TIMEOUT);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      wait_sent(env, LOSS_START);
      env.allow_lock_loss("signal loss");
      env.scoreboard.allow_gap();
      wait_unlock(env, env.symbols_now() + LOSS_SYMBOLS, unlocked, lost_at);
      if (!unlocked) env.fail("lock held with the signal gone");

      // lock_lost is enabled by the firmware, so o_irq must be high
      env.firmware.read_register(IRQ_STATUS, value);
      if (!value[IRQ_STATUS_LOCK_LOST_SHIFT]) env.fail("IRQ_STATUS.lock_lost clear after o_lock fell");
      if (env.pins.irq !== 1'b1) env.fail("o_irq low with lock_lost pending");
      env.apb.write(IRQ_STATUS, IRQ_STATUS_LOCK_LOST_MASK);

      wait_sent(env, LOSS_START + LOSS_SYMBOLS);
      env.firmware.read_register(RESTART_COUNT, restarts);
      $display("%s: signal back at symbol %.1f after %0d restarts", name, env.symbols_now(),
               restarts);
      if (restarts == 0) env.fail("no acquisition restart while the signal was gone");

      // Packets held in the pipeline at the fade take the first allowance,
      // and the restart's flush opens a second gap
      env.scoreboard.allow_gap();
      env.wait_lock(LOCK_SYMBOLS, locked);
      if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
    end
    env.firmware.read_register(RESTART_COUNT, restarts);
    $display("METRIC %s lost_at %.1f relock %0d restarts %0d", name, lost_at, env.lock_symbol,
             restarts);
    env.finish(MIN_PACKETS, 1'b0);
  endtask
endclass
