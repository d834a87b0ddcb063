// =============================================================================
// test.svh : 2K QPSK through a static echo
// =============================================================================

class top_2k_qpsk_echo extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned PACKET_SYMBOLS = 60;
  localparam int unsigned MIN_PACKETS = 24;
  localparam int unsigned ECHO_DELAY = 307;
  localparam real ECHO_AMPLITUDE = 0.7;
  localparam real ECHO_PHASE_DEG = 40.0;

  function new();
    super.new("top_2k_qpsk_echo");
    watchdog_cycles = 64'd24_000_000;
  endfunction

  task body();
    cdm_top_env env = new_env();
    bit         locked;
    bit         done;

    env.build();
    env.source.channel.add_echo(ECHO_DELAY, ECHO_AMPLITUDE, ECHO_PHASE_DEG);
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
    env.finish(MIN_PACKETS);
  endtask
endclass
