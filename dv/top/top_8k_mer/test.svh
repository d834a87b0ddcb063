// =============================================================================
// test.svh : MER readout against the equalizer boundary, 8K 64-QAM
// =============================================================================

class top_8k_mer extends cdm_mer_sweep_test;
  function new();
    super.new("top_8k_mer");
    mode = MODE_8K;
    guard = GUARD_1_32;
    points = '{40.0, 35.0, 30.0, 25.0, 20.0};
    lock_symbols = 80;
    min_packets = 100;
    watchdog_cycles = 64'd40_000_000;
  endfunction
endclass
