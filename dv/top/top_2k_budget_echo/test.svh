// =============================================================================
// test.svh : numeric budget at each unit boundary, 0 dB echo at 0.9 Ng
// =============================================================================

class top_2k_budget_echo extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned MIN_PACKETS = 60;
  localparam int unsigned DUMP_SYMBOLS = 24;
  mode_e       mode = MODE_2K;
  int unsigned echo_delay = 461;

  function new(string name = "top_2k_budget_echo");
    super.new(name);
    watchdog_cycles = 64'd24_000_000;
  endfunction

  virtual function void channel(cdm_top_env env);
    env.source.channel.add_echo(echo_delay, 1.0, 0.0);
  endfunction

  // Register writes of the test before the start and after lock
  virtual function void configure(cdm_top_env env);
  endfunction

  virtual task after_lock(cdm_top_env env);
  endtask

  task body();
    cdm_top_env env;
    bit         locked;

    env = new_env();
    env.config_h.constellation = CONST_64QAM;
    env.config_h.rate = RATE_2_3;
    env.config_h.mode = mode;
    env.build();
    channel(env);
    configure(env);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) after_lock(env);
    // The figures and their limits are taken by check.py from the dump
    if (locked) begin
      boundary_file = $fopen({env.outdir, "/boundary.txt"}, "w");
      repeat (DUMP_SYMBOLS * env.symbol_clocks()) @(posedge env.pins.clk);
    end
    if (boundary_file != 0) $fclose(boundary_file);
    boundary_file = 0;
    env.finish(MIN_PACKETS);
  endtask
endclass
