// =============================================================================
// test.svh : implementation MER, 2K 64-QAM through a 0 dB echo at 0.9 Ng
// =============================================================================

// The limit is the requirement's 45 dB. The figure is printed beside the one
// measured before the tuner word was confined to the guard, and the _floor
// tests fail below that earlier figure.
class top_2k_64qam_echo extends cdm_top_test;
  localparam int unsigned MIN_PACKETS = 60;
  localparam int unsigned MER_SYMBOLS = 16;
  localparam int unsigned SKIP_SYMBOLS = 4;
  localparam real REQUIRED_DB = 45.0;
  mode_e       mode = MODE_2K;
  int unsigned echo_delay = 461;
  int unsigned lock_symbols = 150;
  real         earlier_db = 60.9;
  real         floor_db = REQUIRED_DB;

  function new(string name = "top_2k_64qam_echo");
    super.new(name);
    watchdog_cycles = 64'd24_000_000;
  endfunction

  task body();
    cdm_top_env   env;
    cdm_mer_check mer;
    bit           locked;
    int unsigned  first;

    env = new_env();
    env.config_h.constellation = CONST_64QAM;
    env.config_h.rate = RATE_2_3;
    env.config_h.mode = mode;
    env.build();
    env.source.channel.add_echo(echo_delay, 1.0, 0.0);
    cdm_mer_check::program_corrections(env);
    mer = new(env, 2);
    env.start();
    env.wait_lock(lock_symbols, locked);
    if (locked) begin
      if (mer_monitor_h != null) first = mer_monitor_h.measured() + SKIP_SYMBOLS;
      check_implementation_mer(env, MER_SYMBOLS, SKIP_SYMBOLS, floor_db);
      if (mer_monitor_h != null) begin
        $display("METRIC %s implementation_mer %.3f requirement %.1f earlier %.1f limit %.1f", name,
                 mer_monitor_h.mer_db(first, first + MER_SYMBOLS - 1), REQUIRED_DB, earlier_db,
                 floor_db);
      end
      mer.compare("64qam echo");
    end
    env.finish(MIN_PACKETS);
  endtask
endclass
