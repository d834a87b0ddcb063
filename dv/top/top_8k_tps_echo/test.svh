// =============================================================================
// test.svh : TPS bits through a 0 dB echo at 0.9 Ng, 8K 64-QAM
// =============================================================================

class top_8k_tps_echo extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 100;
  localparam int unsigned MIN_PACKETS = 100;
  localparam int unsigned ECHO_DELAY = 1843;
  localparam int unsigned TPS_SYMBOLS = 180;
  localparam int unsigned FRAME_CONFIRM = 1;
  localparam int unsigned FIRST_FRAME_NUMBER = 3;

  function new();
    super.new("top_8k_tps_echo");
    watchdog_cycles = 64'd70_000_000;
  endfunction

  task body();
    cdm_top_env   env;
    cdm_tps_reader tps;
    bit            locked;
    logic    [2:0] state;
    bit            lock;

    env = new_env();
    env.config_h.constellation = CONST_64QAM;
    env.config_h.rate = RATE_2_3;
    env.config_h.mode = MODE_8K;
    env.config_h.tps_first_frame = FIRST_FRAME_NUMBER;
    env.build();
    env.source.channel.add_echo(ECHO_DELAY, 1.0, 0.0);
    tps = new(env.apb, env.source.tx, env.symbol_clocks());
    env.firmware.add_write(TPS_CFG, tps.config_value(FRAME_CONFIRM));
    env.start();
    fork
      tps.run();
    join_none
    env.wait_lock(LOCK_SYMBOLS, locked);
    // One whole frame through the echo, every bit right
    while (env.symbols_now() < TPS_SYMBOLS && tps.frames_read == 0) begin
      repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
      env.poll_state(state, lock);
    end
    tps.stop = 1'b1;
    $display("%s: %s", name, tps.summary());
    $display("METRIC %s tps_frames %0d wrong_bits %0d", name, tps.frames_read, tps.wrong_bits);
    if (tps.errors != 0) env.fail($sformatf("%0d TPS check failures", tps.errors));
    if (tps.frames_read == 0) env.fail("no TPS frame latched");
    env.finish(MIN_PACKETS);
  endtask
endclass
