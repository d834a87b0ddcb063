// =============================================================================
// test.svh : 34-symbol fade in 2K 64-QAM, relock without a flush
// =============================================================================

class top_2k_fade extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned RELOCK_SYMBOLS = 80;
  localparam int unsigned PACKET_SYMBOLS = 40;
  localparam int unsigned MIN_PACKETS = 60;
  localparam int unsigned FADE_START = 70;
  localparam int unsigned FADE_SYMBOLS = 34;
  localparam real CN_DB = 35.0;

  function new();
    super.new("top_2k_fade");
    watchdog_cycles = 64'd32_000_000;
  endfunction

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          unlocked;
    bit          done;
    real         lost_at;
    logic [31:0] restarts;
    logic [31:0] restarts_before;
    logic [31:0] value;

    env = new_env();
    env.config_h.constellation = CONST_64QAM;
    env.config_h.rate = RATE_2_3;
    env.build();
    env.source.channel.add_fade(FADE_START, FADE_SYMBOLS);
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      wait_sent(env, FADE_START);
      env.allow_lock_loss("fade");
      $display("%s: fade from symbol %.1f, %0d packets before it", name, env.symbols_now(),
               env.scoreboard.delivered);
      if (env.scoreboard.delivered == 0) env.fail("no packet before the fade");
      env.firmware.read_register(RESTART_COUNT, restarts_before);

      // Packets held in the decoder when the fade starts are lost, so the
      // stream may jump once, never repeat
      env.scoreboard.allow_gap();
      wait_unlock(env, env.symbols_now() + FADE_SYMBOLS + 10, unlocked, lost_at);
      if (!unlocked) env.fail("lock held through the fade");
      wait_sent(env, FADE_START + FADE_SYMBOLS);

      // Packets lost in the fade leave one gap after the relock
      env.scoreboard.allow_gap();
      env.wait_lock(RELOCK_SYMBOLS, locked);
      if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);

      // The fade is far shorter than every timeout, so the relock needs no restart
      env.firmware.read_register(RESTART_COUNT, restarts);
      if (restarts != restarts_before) begin
        env.fail($sformatf("%0d restarts during the fade and relock", restarts - restarts_before));
      end
    end
    env.firmware.read_register(RESTART_COUNT, restarts);
    env.firmware.read_register(LOOP_STATUS, value);
    $display("METRIC %s lost_at %.1f relock %0d restarts %0d loop_status 0x%08h", name, lost_at,
             env.lock_symbol, restarts, value);
    env.finish(MIN_PACKETS, 1'b0);
  endtask
endclass
