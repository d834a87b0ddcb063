// =============================================================================
// test.svh : MER readout against the equalizer boundary, 2K 64-QAM
// =============================================================================

class top_2k_mer extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned MIN_PACKETS = 100;
  localparam int unsigned AVERAGE_LOG2 = 2;
  localparam real CN_DB[5] = '{40.0, 35.0, 30.0, 25.0, 20.0};

  function new();
    super.new("top_2k_mer");
    watchdog_cycles = 64'd24_000_000;
  endfunction

  task body();
    cdm_top_env   env;
    cdm_mer_check mer;
    bit           locked;

    env = new_env();
    env.config_h.constellation = CONST_64QAM;
    env.config_h.rate = RATE_2_3;
    env.build();
    env.source.channel.add_noise(CN_DB[0], env.seed * 7 + 3);
    env.firmware.add_write(MER_CFG, cdm_mer_check::config_value(AVERAGE_LOG2));
    mer = new(env, AVERAGE_LOG2);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) foreach (CN_DB[i]) mer.point(CN_DB[i], "64qam");
    env.finish(MIN_PACKETS);
  endtask
endclass
