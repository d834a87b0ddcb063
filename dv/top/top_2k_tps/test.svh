// =============================================================================
// test.svh : TPS frames read by firmware in 2K
// =============================================================================

class top_2k_tps extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned TPS_SYMBOLS = 520;
  localparam int unsigned MIN_FRAMES = 3;
  localparam int unsigned MIN_PACKETS = 24;
  localparam int unsigned SYNC_AFTER_ESTIMATE = 2 * SYMBOLS_PER_FRAME;
  localparam int unsigned FIRST_FRAME_NUMBER = 1;

  function new();
    super.new("top_2k_tps");
    watchdog_cycles = 64'd56_000_000;
  endfunction

  task body();
    cdm_top_env    env;
    cdm_tps_reader tps;
    bit            locked;
    logic    [2:0] state;
    bit            lock;
    real           limit;
    real           delay;

    env = new_env();
    env.config_h.tps_first_frame = FIRST_FRAME_NUMBER;
    env.build();
    tps = new(env.apb, env.source.tx, env.symbol_clocks());
    env.firmware.add_write(TPS_CFG, tps.config_value());
    env.start();
    fork
      tps.run();
    join_none
    env.wait_lock(LOCK_SYMBOLS, locked);

    // Frames on both sides of a superframe boundary
    limit = real'(TPS_SYMBOLS);
    while (env.symbols_now() < limit &&
           !(tps.frames_read >= MIN_FRAMES && tps.superframe_crossings > 0)) begin
      repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
      env.poll_state(state, lock);
    end
    tps.stop = 1'b1;
    $display("top_2k_tps: %s", tps.summary());

    delay = tps.frame_sync_symbol - tps.est_valid_symbol;
    $display("METRIC top_2k_tps est_valid %.1f frame_sync %.1f after %.1f symbols frames %0d",
             tps.est_valid_symbol, tps.frame_sync_symbol, delay, tps.frames_read);
    if (tps.errors != 0) env.fail($sformatf("%0d TPS check failures", tps.errors));
    if (tps.frames_read < MIN_FRAMES) env.fail($sformatf("%0d TPS frames read", tps.frames_read));
    if (tps.superframe_crossings == 0) env.fail("no superframe boundary crossed");
    if (tps.inverted_frames == 0) env.fail("no frame with the inverted sync word");
    if (tps.est_valid_symbol < 0.0 || tps.frame_sync_symbol < 0.0) begin
      env.fail("estimate or frame sync never seen");
    end else if (delay > SYNC_AFTER_ESTIMATE + 0.5) begin
      env.fail($sformatf("frame sync %.1f symbols after a valid estimate", delay));
    end
    env.finish(MIN_PACKETS);
  endtask
endclass
