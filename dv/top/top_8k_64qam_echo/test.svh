// =============================================================================
// test.svh : implementation MER, 8K 64-QAM through a 0 dB echo at 0.9 Ng
// =============================================================================

class top_8k_64qam_echo extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 100;
  localparam int unsigned MIN_PACKETS = 60;
  localparam int unsigned MER_SYMBOLS = 16;
  localparam int unsigned SKIP_SYMBOLS = 4;
  localparam real MER_FLOOR_DB = 45.0;
  localparam int unsigned ECHO_DELAY = 1843;

  function new();
    super.new("top_8k_64qam_echo");
    watchdog_cycles = 64'd40_000_000;
  endfunction

  task body();
    cdm_top_env   env;
    cdm_mer_check mer;
    bit           locked;

    env = new_env();
    env.config_h.constellation = CONST_64QAM;
    env.config_h.rate = RATE_2_3;
    env.config_h.mode = MODE_8K;
    env.build();
    env.source.channel.add_echo(ECHO_DELAY, 1.0, 0.0);
    mer = new(env, 2);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) begin
      check_implementation_mer(env, MER_SYMBOLS, SKIP_SYMBOLS, MER_FLOOR_DB);
      mer.compare("64qam echo");
    end
    env.finish(MIN_PACKETS);
  endtask
endclass
