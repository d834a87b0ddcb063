// =============================================================================
// test.svh : per-carrier MER against the true MER over 256 symbols
// =============================================================================

class top_2k_true_carrier_mer extends cdm_true_mer_test;
  function new();
    super.new("top_2k_true_carrier_mer");
    carrier_points = '{35.0, 20.0};
    carrier_log2 = 8;
    watchdog_cycles = 64'd64_000_000;
  endfunction
endclass
