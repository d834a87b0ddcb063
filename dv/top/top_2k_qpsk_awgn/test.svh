// =============================================================================
// test.svh : 2K QPSK in AWGN
// =============================================================================

class top_2k_qpsk_awgn extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned PACKET_SYMBOLS = 60;
  localparam int unsigned MIN_PACKETS = 24;
  localparam real NOISE_CN_DB = 10.0;

  function new();
    super.new("top_2k_qpsk_awgn");
    watchdog_cycles = 64'd24_000_000;
  endfunction

  task body();
    cdm_top_env env = new_env();
    bit         locked;
    bit         done;

    env.build();
    env.source.channel.add_noise(NOISE_CN_DB, 17);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
    env.finish(MIN_PACKETS);
  endtask
endclass
