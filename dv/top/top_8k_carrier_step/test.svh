// =============================================================================
// test.svh : carrier step above twice the threshold in 8K guard 1/32
// =============================================================================

// 8K guard 1/32 has the shortest symbol period against the pre-pass latency,
// the worst case for the fall of lock. A carrier step of 2.3 times the
// residual that the reset threshold stands for must drop o_lock within 19.1
// symbol periods (tracking datasheet, section 7.2), and the block must lock
// again without a restart.
class top_8k_carrier_step extends cdm_mode_test;
  localparam real         STEP_SPACINGS  = 0.035;
  localparam real         FALL_LIMIT     = 19.1;
  localparam int unsigned RELOCK_SYMBOLS = 50;
  localparam real         CN_DB          = 30.0;

  carrier_step_stage step;
  longint            lock_fall_cycle;

  function new();
    super.new("top_8k_carrier_step");
    mode = MODE_8K;
    guard = GUARD_1_32;
    min_packets = 48;
    lock_symbols = 100;
    extra_symbols = RELOCK_SYMBOLS + 10;
  endfunction

  virtual function void add_channel();
    step = new(env.config_h.nu());
    env.source.channel.stages.push_back(step);
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
  endfunction

  local task automatic watch_fall();
    @(negedge env.pins.lock);
    lock_fall_cycle = env.cycle;
  endtask

  virtual task stimulus();
    logic [31:0] restarts;
    logic [31:0] after;
    longint      step_cycle;
    real         fall;
    bit          locked;
    bit          done;

    env.apb.read(RESTART_COUNT, restarts);
    lock_fall_cycle = -1;
    fork
      watch_fall();
    join_none
    env.wait_mid_symbol();
    env.allow_lock_loss("carrier step");
    step.offset = STEP_SPACINGS;
    step_cycle = env.cycle;
    $display("%s: carrier offset steps to %.4f spacings at symbol %.2f", name, STEP_SPACINGS,
             env.symbols_now());

    repeat (int'((FALL_LIMIT + 1.0) * env.symbol_clocks())) @(posedge env.pins.clk);
    if (lock_fall_cycle < 0) begin
      env.fail($sformatf("o_lock still high %.1f symbol periods after the step", FALL_LIMIT + 1.0));
      return;
    end
    fall = real'(lock_fall_cycle - step_cycle) / env.symbol_clocks();
    $display("METRIC %s lock_fall_periods %.2f", name, fall);
    if (fall > FALL_LIMIT) begin
      env.fail($sformatf("o_lock fell %.2f symbol periods after the step, limit %.1f", fall,
                         FALL_LIMIT));
    end
    env.scoreboard.allow_gap();

    env.wait_lock(RELOCK_SYMBOLS, locked);
    env.apb.read(RESTART_COUNT, after);
    if (after != restarts) env.fail($sformatf("RESTART_COUNT went from %0d to %0d", restarts, after));
    if (locked) more_packets(min_packets / 2, RELOCK_SYMBOLS, done);
  endtask
endclass
