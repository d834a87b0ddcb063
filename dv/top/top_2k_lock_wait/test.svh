// =============================================================================
// test.svh : lock waits for loop locks and TPS frame sync
// =============================================================================

// Carrier offset that can be changed between samples with no phase jump
class carrier_step_stage extends cdm_chan_stage;
  real         offset;
  local real   angle;
  local real   nu;

  function new(int unsigned nu);
    this.nu = real'(nu);
    offset = 0.0;
    angle = 0.0;
  endfunction

  virtual function void process(ref real re, ref real im);
    real rotated_re = re * $cos(angle) - im * $sin(angle);
    real rotated_im = re * $sin(angle) + im * $cos(angle);
    re = rotated_re;
    im = rotated_im;
    angle += 2.0 * PI * offset / nu;
    if (angle >= PI) angle -= 2.0 * PI;
    if (angle < -PI) angle += 2.0 * PI;
  endfunction

  virtual function real output_power(real input_power);
    return input_power;
  endfunction

  virtual function string describe();
    return $sformatf("%.6f", offset);
  endfunction

  virtual function bit carrier_shift(output real spacings);
    spacings = offset;
    return 1'b1;
  endfunction
endclass

class top_2k_lock_wait extends cdm_top_test;
  localparam logic [2:0]  LOOP_WAIT       = 3'b111;
  localparam int unsigned FRAME_CONFIRM   = 3;
  localparam int unsigned TO_SYNC_SYMBOLS = 280;
  localparam int unsigned LOCK_SYMBOLS    = 300;
  localparam int unsigned RELOCK_SYMBOLS  = 80;
  localparam int unsigned PACKET_SYMBOLS  = 40;
  localparam int unsigned MIN_PACKETS     = 12;
  localparam int unsigned POLLS           = 32;
  localparam int unsigned SYMBOL_CLOCKS   = 92_160;

  // The carrier error is Δf·(Nu + Ng)/Nu·2^16 per symbol, so 0.04 spacings
  // gives about 3,300 against the threshold of 512. The tracking gains leave
  // the filtered error above the threshold for more than 8 symbols from
  // 0.02 spacings on, so 0.04 has a margin of two.
  localparam real OFFSET_STEP = 0.04;
  localparam int  NCO_STEP    = int'(OFFSET_STEP * 65536.0);
  localparam int  NCO_MARGIN  = NCO_STEP / 20;

  typedef enum int {
    RULE_LOOPS,
    RULE_ESTIMATE,
    RULE_FRAME,
    RULE_STUCK_LOOP,
    RULE_STUCK_SYNC,
    RULE_COUNT
  } rule_e;

  cdm_top_env        env;
  carrier_step_stage step;
  int unsigned       violations     [RULE_COUNT];
  logic        [2:0] state;
  bit                lock;
  logic       [31:0] before_loops;
  logic       [31:0] before_tps;
  logic       [31:0] before_chest;
  logic       [31:0] before_outer;
  logic       [31:0] after_loops;
  logic       [31:0] after_tps;
  logic       [31:0] after_chest;
  logic       [31:0] after_outer;
  longint            lock_fall_cycle;

  function new();
    super.new("top_2k_lock_wait");
    watchdog_cycles = longint'(LOCK_SYMBOLS + 2 * PACKET_SYMBOLS + RELOCK_SYMBOLS + 20) *
        SYMBOL_CLOCKS;
  endfunction

  local function void violate(rule_e rule, string message);
    if (violations[rule] == 0) env.fail(message);
    violations[rule]++;
  endfunction

  local function string bits_text(logic [31:0] value);
    return $sformatf("car %0d sam %0d tim %0d", value[LOOP_STATUS_CAR_LOCK_SHIFT],
                     value[LOOP_STATUS_SAM_LOCK_SHIFT], value[LOOP_STATUS_TIM_LOCK_SHIFT]);
  endfunction

  // -------------------------------------------------------------------------
  // Status around each LOCK_STATE read
  // -------------------------------------------------------------------------
  local task automatic read_status(output logic [31:0] loops, output logic [31:0] tps,
                                   output logic [31:0] chest, output logic [31:0] outer);
    env.firmware.read_register(LOOP_STATUS, loops);
    env.firmware.read_register(TPS_STATUS, tps);
    env.firmware.read_register(CHEST_STATUS, chest);
    env.firmware.read_register(OUTER_STATUS, outer);
  endtask

  // A condition counts as held or missing only when both reads agree, so a
  // status that changes between them never fails a rule.
  local function bit loops_missing();
    return ((before_loops[2:0] | after_loops[2:0]) & LOOP_WAIT) != LOOP_WAIT;
  endfunction

  local function bit loops_held();
    return ((before_loops[2:0] & after_loops[2:0]) & LOOP_WAIT) == LOOP_WAIT;
  endfunction

  local function bit phase_held(logic [31:0] chest, logic [31:0] tps);
    return chest[CHEST_STATUS_PILOT_PHASE_OK_SHIFT] && !chest[CHEST_STATUS_PILOT_PHASE_FAIL_SHIFT] &&
        (!tps[TPS_STATUS_PHASE_MISMATCH_SHIFT] || !tps[TPS_STATUS_FRAME_SYNC_SHIFT]);
  endfunction

  local task automatic poll();
    string text;
    read_status(before_loops, before_tps, before_chest, before_outer);
    env.poll_state(state, lock);
    read_status(after_loops, after_tps, after_chest, after_outer);
    text = $sformatf("%s at symbol %.2f", state_name(state), env.symbols_now());

    // Conditions each state needs
    if (int'(state) >= LOCK_STATE_FILL && loops_missing()) begin
      violate(RULE_LOOPS, $sformatf("%s with loop locks %s, then %s", text, bits_text(
              before_loops), bits_text(after_loops)));
    end
    if (int'(state) >= LOCK_STATE_SYNC && !before_chest[CHEST_STATUS_EST_VALID_SHIFT] &&
        !after_chest[CHEST_STATUS_EST_VALID_SHIFT]) begin
      violate(RULE_ESTIMATE, {text, " with est_valid 0"});
    end
    if (int'(state) == LOCK_STATE_LOCKED && !before_tps[TPS_STATUS_FRAME_SYNC_SHIFT] &&
        !after_tps[TPS_STATUS_FRAME_SYNC_SHIFT]) begin
      violate(RULE_FRAME, {text, " with TPS_STATUS.frame_sync 0"});
    end

    // Conditions that must move the state on
    if (int'(state) == LOCK_STATE_LOOP && loops_held() && phase_held(before_chest, before_tps) &&
        phase_held(after_chest, after_tps)) begin
      violate(RULE_STUCK_LOOP, {text, " with every loop locked and the pilot phase held"});
    end
    if (int'(state) == LOCK_STATE_SYNC && loops_held() && phase_held(before_chest, before_tps) &&
        phase_held(after_chest, after_tps) && before_chest[CHEST_STATUS_EST_VALID_SHIFT] &&
        after_chest[CHEST_STATUS_EST_VALID_SHIFT] && before_outer[OUTER_STATUS_SYNC_SHIFT] &&
        after_outer[OUTER_STATUS_SYNC_SHIFT] && before_tps[TPS_STATUS_FRAME_SYNC_SHIFT] &&
        after_tps[TPS_STATUS_FRAME_SYNC_SHIFT]) begin
      violate(RULE_STUCK_SYNC, {text, " with outer sync and frame sync held"});
    end
  endtask

  local task automatic wait_poll();
    repeat (SYMBOL_CLOCKS / POLLS) @(posedge pins.clk);
    poll();
  endtask

  // -------------------------------------------------------------------------
  // Acquisition
  // -------------------------------------------------------------------------
  // A state that passed between two polls must have had its exit condition
  // already met, which the reads just before the state read still show.
  local function bit exit_held(int unsigned passed);
    case (passed)
      LOCK_STATE_LOOP: return loops_held() && phase_held(before_chest, before_tps);
      LOCK_STATE_FILL: return before_chest[CHEST_STATUS_EST_VALID_SHIFT];
      LOCK_STATE_SYNC:
      return before_outer[OUTER_STATUS_SYNC_SHIFT] && before_tps[TPS_STATUS_FRAME_SYNC_SHIFT];
      default: return 1'b1;
    endcase
  endfunction

  local task automatic acquire(output bit locked);
    bit          seen         [8];
    logic  [2:0] previous     = 3'd0;
    int unsigned waiting      = 0;
    int unsigned frame_waits  = 0;
    real         limit        = env.symbols_now() + LOCK_SYMBOLS;
    real         first_lock   [3];

    locked = 1'b0;
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (first_lock[i]) first_lock[i] = -1.0;
    while (env.symbols_now() < limit) begin
      wait_poll();
      seen[state] = 1'b1;
      if (state < previous) begin
        env.fail($sformatf("lock state went back from %s to %s at symbol %.2f before lock",
                           state_name(previous), state_name(state), env.symbols_now()));
      end
      for (int unsigned passed = int'(previous) + 1; passed < int'(state); passed++) begin
        if (passed < LOCK_STATE_LOOP) continue;
        $display("%s: %s passed between two polls at symbol %.2f", name, state_name(3'(passed)),
                 env.symbols_now());
        if (!exit_held(passed)) begin
          env.fail($sformatf("%s passed at symbol %.2f without its exit condition", state_name(
                             3'(passed)), env.symbols_now()));
        end
      end
      foreach (first_lock[i]) begin
        if (first_lock[i] < 0.0 && before_loops[i] && after_loops[i]) begin
          first_lock[i] = env.symbols_now();
        end
      end
      if (int'(state) == LOCK_STATE_LOOP && !loops_held()) waiting++;
      if (int'(state) == LOCK_STATE_SYNC && !before_tps[TPS_STATUS_FRAME_SYNC_SHIFT] &&
          !after_tps[TPS_STATUS_FRAME_SYNC_SHIFT]) begin
        frame_waits++;
      end
      previous = state;
      if (lock) break;
    end

    if (!lock) begin
      env.fail($sformatf("no lock within %0d symbols, stopped in %s", LOCK_SYMBOLS, state_name(
               state)));
      env.report_progress();
      return;
    end
    locked = 1'b1;
    env.lock_symbol = int'(env.symbols_now());
    $display("%s: car_lock at symbol %.2f, sam_lock at %.2f, tim_lock at %.2f", name,
             first_lock[0], first_lock[1], first_lock[2]);
    $display("%s: LOOP waited %0d polls for the loop locks, SYNC %0d polls for frame sync", name,
             waiting, frame_waits);
    if (!seen[LOCK_STATE_LOOP]) env.fail("LOOP never seen before lock");
    env.check_lock_interrupt();
  endtask

  // -------------------------------------------------------------------------
  // Packets while locked
  // -------------------------------------------------------------------------
  local task automatic locked_packets(int unsigned count, string phase);
    int unsigned first = env.scoreboard.delivered;
    real         limit = env.symbols_now() + PACKET_SYMBOLS;
    while (env.scoreboard.delivered < first + count && env.symbols_now() < limit) begin
      wait_poll();
      if (!lock) begin
        env.fail($sformatf("lock lost in %s at symbol %.2f, state %s", phase, env.symbols_now(),
                           state_name(state)));
        return;
      end
    end
    if (env.scoreboard.delivered < first + count) begin
      env.fail($sformatf("%0d of %0d packets in %s within %0d symbols",
                         env.scoreboard.delivered - first, count, phase, PACKET_SYMBOLS));
    end
  endtask

  // -------------------------------------------------------------------------
  // Carrier step while locked
  // -------------------------------------------------------------------------
  local task automatic watch_lock_fall();
    @(negedge pins.lock);
    lock_fall_cycle = env.cycle;
  endtask

  local task automatic carrier_step();
    logic [31:0] restarts;
    logic [31:0] restarts_after;
    logic [31:0] raw;
    logic [31:0] nco_before;
    logic [31:0] nco_after;
    int          nco_moved;
    bit          left      = 1'b0;
    bit          back      = 1'b0;
    bit          seen_loop = 1'b0;
    logic  [2:0] previous  = 3'(LOCK_STATE_LOCKED);
    real         limit;
    longint      step_cycle;

    env.firmware.read_register(RESTART_COUNT, restarts);
    env.firmware.read_register(NCO_WORD, nco_before);
    env.firmware.read_register(IRQ_RAW, raw);
    if (raw[IRQ_RAW_LOCK_LOST_SHIFT]) env.fail("IRQ_RAW.lock_lost set before the carrier step");

    lock_fall_cycle = -1;
    fork
      watch_lock_fall();
    join_none
    env.wait_mid_symbol();
    env.allow_lock_loss("carrier step");
    step.offset = OFFSET_STEP;
    step_cycle = env.cycle;
    $display("%s: carrier offset steps to %.3f spacings at symbol %.2f", name, OFFSET_STEP,
             env.symbols_now());

    limit = env.symbols_now() + RELOCK_SYMBOLS;
    while (!back && env.symbols_now() < limit) begin
      wait_poll();
      if (!lock && !left) begin
        left = 1'b1;
        if (pins.lock !== 1'b0) env.fail("o_lock high after LOCK_STATE left LOCKED");
        env.firmware.read_register(IRQ_RAW, raw);
        if (!raw[IRQ_RAW_LOCK_LOST_SHIFT]) env.fail("IRQ_RAW.lock_lost clear after the lock fell");
        if (pins.irq !== 1'b1) env.fail("o_irq low with lock_lost enabled and pending");
      end
      if (left) env.scoreboard.allow_gap();
      if (left && int'(state) < LOCK_STATE_LOOP) begin
        env.fail($sformatf("lock state %s at symbol %.2f after the carrier step", state_name(state),
                           env.symbols_now()));
      end
      if (int'(state) == LOCK_STATE_LOOP) seen_loop = 1'b1;
      for (int unsigned passed = int'(previous) + 1; left && passed < int'(state); passed++) begin
        if (!exit_held(passed)) begin
          env.fail($sformatf("%s passed at symbol %.2f without its exit condition", state_name(
                             3'(passed)), env.symbols_now()));
        end
      end
      previous = state;
      if (left && lock) back = 1'b1;
    end

    if (!left) begin
      env.fail($sformatf("lock held for %0d symbols after a step of %.3f spacings", RELOCK_SYMBOLS,
                         OFFSET_STEP));
      return;
    end
    if (lock_fall_cycle < 0) env.fail("no fall of o_lock seen");
    else begin
      $display("%s: o_lock fell %.2f symbols after the step", name,
               real'(lock_fall_cycle - step_cycle) / SYMBOL_CLOCKS);
    end
    if (!seen_loop) env.fail("LOOP never seen after the carrier step");
    if (!back) begin
      env.fail($sformatf("no lock within %0d symbols of the carrier step, stopped in %s",
                         RELOCK_SYMBOLS, state_name(state)));
      env.report_progress();
      return;
    end
    $display("%s: lock back at symbol %.2f", name, env.symbols_now());
    env.firmware.read_register(RESTART_COUNT, restarts_after);
    if (restarts_after != restarts) begin
      env.fail($sformatf("RESTART_COUNT went from %0d to %0d over the relock", restarts,
                         restarts_after));
    end
    env.check_lock_interrupt();
    locked_packets(MIN_PACKETS, "the relock");

    // NCO_WORD holds 16 fraction bits of a spacing
    env.firmware.read_register(NCO_WORD, nco_after);
    nco_moved = int'(nco_after) - int'(nco_before);
    if (nco_moved < 0) nco_moved = -nco_moved;
    $display("%s: NCO_WORD moved by %0d LSB", name, nco_moved);
    if (nco_moved < NCO_STEP - NCO_MARGIN || nco_moved > NCO_STEP + NCO_MARGIN) begin
      env.fail($sformatf("NCO_WORD moved by %0d LSB, expected %0d", nco_moved, NCO_STEP));
    end
  endtask

  task body();
    cdm_tps_reader tps;
    bit            locked;
    logic   [31:0] value;

    env = new_env();
    foreach (violations[i]) violations[i] = 0;
    env.build();
    step = new(env.config_h.nu());
    env.source.channel.stages.push_back(step);
    env.firmware.add_write(LOCK_CFG,
                           (32'(LOOP_WAIT) << LOCK_CFG_LOOP_WAIT_SHIFT) | LOCK_CFG_NEED_FRAME_MASK);

    // Frame sync needs one more frame than the reset value asks for, so that
    // it comes after the loop locks and SYNC has to wait for it. TO_SYNC
    // stays above (confirm + 1) frames.
    env.firmware.add_write(TO_SYNC, 32'(TO_SYNC_SYMBOLS));
    tps = new(env.apb, env.source.tx, env.symbol_clocks());
    env.firmware.add_write(TPS_CFG, tps.config_value(FRAME_CONFIRM));
    env.start();
    env.apb.read_expect(LOCK_CFG,
                        (32'(LOOP_WAIT) << LOCK_CFG_LOOP_WAIT_SHIFT) | LOCK_CFG_NEED_FRAME_MASK);
    env.apb.read_expect(TPS_CFG, tps.config_value(FRAME_CONFIRM), rw_mask(TPS_CFG));

    acquire(locked);
    if (locked) locked_packets(MIN_PACKETS, "the first lock");
    env.firmware.read_register(UNCORRECTABLE, value);
    if (value != 0) env.fail($sformatf("UNCORRECTABLE %0d before the carrier step", value));
    if (env.scoreboard.flagged != 0) begin
      env.fail($sformatf("%0d flagged packets before the carrier step", env.scoreboard.flagged));
    end
    if (locked) carrier_step();

    foreach (violations[i]) begin
      rule_e rule = rule_e'(i);
      if (violations[i] > 1) begin
        $display("%s: %s broken at %0d polls", name, rule.name(), violations[i]);
      end
    end
    env.finish(2 * MIN_PACKETS, 1'b0);
  endtask
endclass
