// =============================================================================
// test.svh : 8K guard 1/32 at +100 ppm
// =============================================================================

class top_8k_ppm_p100 extends cdm_channel_test;
  function new();
    super.new("top_8k_ppm_p100");
    mode = MODE_8K;
    guard = GUARD_1_32;
    sampling_ppm = 100.0;
    lock_symbols = 80;
    min_packets = 24;
    watchdog_cycles = 64'd40_000_000;
  endfunction
endclass
