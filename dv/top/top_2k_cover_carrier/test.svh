// =============================================================================
// test.svh : carrier loop added to loop_wait while locked
// =============================================================================

// The carrier lock threshold is 0, so the carrier detector never locks and
// the carrier residual always lies above its invariant threshold. With
// loop_wait 6 the block locks on the sampling and timing loops. Writing
// loop_wait 7 while locked must take the state to LOOP in the cycle after
// the write acts (interface specification, section 8.2), and writing 6 again
// must regain lock without a flush. The lock invariant checker runs as in
// every test.
class top_2k_cover_carrier extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS   = 150;
  localparam int unsigned MIN_PACKETS    = 24;
  localparam logic [2:0]  WAIT_UNCOVERED = 3'b110;
  localparam logic [2:0]  WAIT_COVERED   = 3'b111;
  localparam int unsigned FALL_CYCLES    = 3;
  localparam real         OFFSET         = 0.1234567;
  localparam real         CN_DB          = 30.0;

  function new();
    super.new("top_2k_cover_carrier");
    watchdog_cycles = 64'd30_000_000;
  endfunction

  local function logic [31:0] lock_config(logic [2:0] loop_wait);
    return 32'(loop_wait) << LOCK_CFG_LOOP_WAIT_SHIFT;
  endfunction

  longint lock_fall_cycle;

  local task automatic watch_fall(cdm_top_env env);
    @(negedge env.pins.lock);
    lock_fall_cycle = env.cycle;
  endtask

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          done;
    logic [31:0] value;
    logic [31:0] restarts;
    logic [31:0] after;
    logic  [2:0] state;
    bit          lock;
    longint      written;

    env = new_env();
    env.build();
    env.source.channel.add_carrier_offset(OFFSET);
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(LOCK_CFG, lock_config(WAIT_UNCOVERED));
    env.firmware.add_write(CAR_LOCK, CAR_LOCK_RESET & CAR_LOCK_COUNT_MASK);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (!locked) begin
      env.finish(MIN_PACKETS);
      return;
    end
    env.wait_packets(MIN_PACKETS / 2, 40, done);
    env.apb.read(LOOP_STATUS, value);
    if (value[LOOP_STATUS_CAR_LOCK_SHIFT]) env.fail("carrier locked with a threshold of 0");
    env.apb.read(RESTART_COUNT, restarts);
    env.apb.write(IRQ_STATUS, IRQ_STATUS_LOCK_LOST_MASK);

    // Cover the carrier loop while locked
    lock_fall_cycle = -1;
    fork
      watch_fall(env);
    join_none
    env.allow_lock_loss("carrier loop covered with a threshold of 0");
    env.apb.write(LOCK_CFG, lock_config(WAIT_COVERED));
    written = env.cycle;
    repeat (FALL_CYCLES + 1) @(posedge env.pins.clk);
    if (lock_fall_cycle < 0) begin
      env.fail($sformatf("o_lock still high %0d cycles after loop_wait 7", FALL_CYCLES));
    end else begin
      $display("METRIC %s lock_fall_cycles %0d", name, lock_fall_cycle - written);
    end
    env.poll_state(state, lock);
    if (int'(state) != LOCK_STATE_LOOP) begin
      env.fail($sformatf("state %s after the carrier loop was covered", state_name(state)));
    end
    env.apb.read(IRQ_RAW, value);
    if (!value[IRQ_RAW_LOCK_LOST_SHIFT]) env.fail("IRQ_RAW.lock_lost clear after the fall");
    env.scoreboard.allow_gap();

    // Uncover it again, relock without a flush
    repeat (2 * env.symbol_clocks()) @(posedge env.pins.clk);
    env.poll_state(state, lock);
    if (int'(state) != LOCK_STATE_LOOP) begin
      env.fail($sformatf("state %s with the carrier detector unlocked", state_name(state)));
    end
    env.apb.write(LOCK_CFG, lock_config(WAIT_UNCOVERED));
    env.wait_lock(4, locked);
    env.apb.read(RESTART_COUNT, after);
    if (after != restarts) begin
      env.fail($sformatf("RESTART_COUNT went from %0d to %0d", restarts, after));
    end
    if (locked) env.wait_packets(MIN_PACKETS, 60, done);
    env.finish(MIN_PACKETS);
  endtask
endclass
