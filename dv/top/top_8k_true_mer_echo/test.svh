// =============================================================================
// test.svh : MER readout against the true MER, 8K 0 dB echo at 0.9 Ng
// =============================================================================

class top_8k_true_mer_echo extends cdm_true_mer_test;
  function new();
    super.new("top_8k_true_mer_echo");
    mode = MODE_8K;
    echo_delay = 1843;
    points = '{40.0, 35.0, 30.0, 25.0, 20.0};
    lock_symbols = 100;
    min_packets = 100;
    watchdog_cycles = 64'd64_000_000;
  endfunction
endclass
