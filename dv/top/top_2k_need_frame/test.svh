// =============================================================================
// test.svh : SYNC waits for TPS frame sync under the reset TO_SYNC
// =============================================================================

class top_2k_need_frame extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 360;
  localparam int unsigned PACKET_SYMBOLS = 60;
  localparam int unsigned MIN_PACKETS = 24;
  localparam int unsigned FRAME_SYMBOLS = 68;

  function new();
    super.new("top_2k_need_frame");
    watchdog_cycles = 64'd48_000_000;
  endfunction

  task body();
    cdm_top_env  env = new_env();
    logic [ 2:0] state;
    bit          lock;
    bit          locked;
    bit          done;
    logic [31:0] value;
    real         limit;
    real         sync_symbol = -1.0;
    int unsigned confirm;
    int unsigned sync_bound;

    env.build();
    env.firmware.add_write(LOCK_CFG, LOCK_CFG_RESET | LOCK_CFG_NEED_FRAME_MASK);
    env.start();
    env.apb.read_expect(TO_SYNC, TO_SYNC_RESET);
    env.apb.read_expect(TPS_CFG, TPS_CFG_RESET);

    // The wait in SYNC must stay below (frame_confirm + 1) frames, which the
    // reset TO_SYNC has to exceed
    confirm = (TPS_CFG_RESET & TPS_CFG_FRAME_CONFIRM_MASK) >> TPS_CFG_FRAME_CONFIRM_SHIFT;
    sync_bound = (confirm + 1) * FRAME_SYMBOLS;
    if ((TO_SYNC_RESET & TO_SYNC_SYMBOLS_MASK) <= sync_bound) begin
      env.fail($sformatf("TO_SYNC resets to %0d, not above %0d", TO_SYNC_RESET, sync_bound));
    end

    // Time SYNC from its first poll to lock
    lock = 1'b0;
    limit = env.symbols_now() + LOCK_SYMBOLS;
    while (!lock && env.symbols_now() < limit) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.poll_state(state, lock);
      if (state == 3'(LOCK_STATE_SYNC) && sync_symbol < 0.0) sync_symbol = env.symbols_now();
    end
    env.wait_lock(1, locked);
    if (locked) begin
      env.firmware.read_register(TPS_STATUS, value);
      if (!value[TPS_STATUS_FRAME_SYNC_SHIFT]) env.fail("LOCKED without TPS frame sync");
      env.firmware.read_register(RESTART_COUNT, value);
      if (value != 0) env.fail($sformatf("RESTART_COUNT %0d before lock", value));
      if (sync_symbol < 0.0) begin
        env.fail("SYNC never seen before lock");
      end else begin
        $display("METRIC %s sync_wait_symbols %.1f bound %0d", name,
                 env.symbols_now() - sync_symbol, sync_bound);
        if (env.symbols_now() - sync_symbol > real'(sync_bound)) begin
          env.fail($sformatf("SYNC waited %.1f symbols, past %0d",
                             env.symbols_now() - sync_symbol, sync_bound));
        end
      end
      env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
    end
    env.finish(MIN_PACKETS);
  endtask
endclass
