// =============================================================================
// test.svh : IR_DROPS with requests at the tightest window rate
// =============================================================================

// Guard 1/32 with the ADC 100 ppm fast brings the windows closest together.
// The estimator requests a profile every second symbol, and by the schedule
// of the FFT datasheet (section 6.4) each request finds the memory free. After
// a flush the estimator requests nothing until its estimate is valid again,
// long after the 1,024-clock clear. IR_DROPS must therefore read 0 after
// reset, through lock, and through a soft reset and relock.
class top_8k_ir_drops extends cdm_top_test;
  localparam int unsigned IR_DROPS_ADDRESS = 32'h001BC;
  localparam int unsigned LOCK_SYMBOLS = 80;
  localparam int unsigned COUNT_SYMBOLS = 24;
  localparam int unsigned MIN_PROFILES = 10;
  localparam int unsigned MIN_PACKETS = 24;
  localparam real SAMPLING_PPM = -100.0;

  function new();
    super.new("top_8k_ir_drops");
    watchdog_cycles = 64'd64_000_000;
  endfunction

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          done;
    int unsigned profiles[2];

    env = new_env();
    env.config_h.mode = MODE_8K;
    env.config_h.guard = GUARD_1_32;
    env.build();
    env.source.sampling_offset_ppm = SAMPLING_PPM;
    env.start();
    expect_no_drops(env, "after reset");
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      count_profiles(env, profiles[0]);
      expect_no_drops(env, "while locked");
      env.soft_reset(2);
      env.wait_lock(LOCK_SYMBOLS, locked);
    end
    if (locked) begin
      count_profiles(env, profiles[1]);
      expect_no_drops(env, "after the soft reset");
      $display("METRIC %s profiles %0d before and %0d after the soft reset", name, profiles[0],
               profiles[1]);
      foreach (profiles[i]) begin
        if (profiles[i] < MIN_PROFILES) begin
          env.fail($sformatf("%0d profiles in %0d symbols, expected at least %0d", profiles[i],
                             COUNT_SYMBOLS, MIN_PROFILES));
        end
      end
      env.wait_packets(MIN_PACKETS, 40, done);
    end
    env.finish(MIN_PACKETS);
  endtask

  // Profiles read back to the equalizer over COUNT_SYMBOLS symbols
  local task automatic count_profiles(cdm_top_env env, output int unsigned profiles);
    real    limit = env.symbols_now() + COUNT_SYMBOLS;
    longint last_end = -1;
    profiles = 0;
    while (env.symbols_now() < limit) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      if (capture_monitor_h != null && capture_monitor_h.ends[2].size() > 0 &&
          capture_monitor_h.ends[2][$] != last_end) begin
        if (last_end >= 0) profiles++;
        last_end = capture_monitor_h.ends[2][$];
      end
    end
  endtask

  // A read answered with PSLVERR is failed by the APB driver
  local task automatic expect_no_drops(cdm_top_env env, string when);
    logic [31:0] value;
    int unsigned errors = env.apb.errors;
    env.firmware.read_register(IR_DROPS_ADDRESS, value);
    if (env.apb.errors != errors) begin
      $display("METRIC %s ir_drops PSLVERR %s at symbol %.1f", name, when, env.symbols_now());
      return;
    end
    $display("METRIC %s ir_drops %0d %s at symbol %.1f", name, value, when, env.symbols_now());
    if (value != 0) env.fail($sformatf("IR_DROPS reads %0d %s, expected 0", value, when));
  endtask
endclass
