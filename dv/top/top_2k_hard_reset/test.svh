// =============================================================================
// test.svh : 2K QPSK hard reset in mid-traffic
// =============================================================================

class top_2k_hard_reset extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned PACKET_SYMBOLS = 40;
  localparam int unsigned MIN_PACKETS = 12;
  localparam int unsigned RESET_CYCLES = 37;

  function new();
    super.new("top_2k_hard_reset");
    watchdog_cycles = 64'd40_000_000;
  endfunction

  task body();
    cdm_top_env env = new_env();
    bit         locked;
    bit         done;

    env.build();
    env.start();

    // Traffic, reset under a packet, then traffic again
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
    if (locked && done) begin
      env.hard_reset(RESET_CYCLES);
      env.wait_lock(LOCK_SYMBOLS, locked);
      if (locked) env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
      if (env.scoreboard.gaps == 0 && done) env.fail("no packet after the reset");
    end
    env.finish(2 * MIN_PACKETS);
  endtask
endclass
