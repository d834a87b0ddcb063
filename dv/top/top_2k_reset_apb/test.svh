// =============================================================================
// test.svh : APB access in the first cycle after each reset
// =============================================================================

// Power-on reset ends with a read of ID in its first cycle, a hard reset
// before lock with a write of IRQ_ENABLE, and a soft reset before lock with
// the write that follows the clearing write. Lock and clean packets follow.
class top_2k_reset_apb extends cdm_mode_test;
  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned SOFT_RESET_SYMBOLS = 1;
  localparam int unsigned SETTLE_SYMBOLS = 3;

  function new();
    super.new("top_2k_reset_apb");
    extra_symbols = 2 * SETTLE_SYMBOLS + SOFT_RESET_SYMBOLS;
  endfunction

  task body();
    bit locked;
    bit done;

    env = new_env();
    configure(env.config_h);
    watchdog_cycles = longint'(lock_symbols + packet_symbols + extra_symbols + 20) *
        env.symbol_clocks();
    env.build();
    env.start();

    repeat (SETTLE_SYMBOLS * env.symbol_clocks()) @(posedge pins.clk);
    env.hard_reset(RESET_CYCLES, 1'b0, 1'b1);
    repeat (SETTLE_SYMBOLS * env.symbol_clocks()) @(posedge pins.clk);
    env.soft_reset(SOFT_RESET_SYMBOLS, 1'b0);

    env.wait_lock(lock_symbols, locked);
    if (locked) env.wait_packets(min_packets, packet_symbols, done);
    env.finish(min_packets);
  endtask
endclass
