// =============================================================================
// test.svh : MER readout against the true MER, 8K 64-QAM flat channel
// =============================================================================

class top_8k_true_mer extends cdm_true_mer_test;
  function new();
    super.new("top_8k_true_mer");
    mode = MODE_8K;
    guard = GUARD_1_32;
    points = '{40.0, 35.0, 30.0, 25.0, 20.0};
    lock_symbols = 80;
    min_packets = 100;
    watchdog_cycles = 64'd40_000_000;
  endfunction
endclass
