// =============================================================================
// test.svh : 8K QPSK 1/2 at guard 1/16
// =============================================================================

class top_8k_guard_1_16 extends cdm_mode_test;

  function new();
    super.new("top_8k_guard_1_16");
    mode = MODE_8K;
    guard = GUARD_1_16;
    bandwidth = BW_8MHZ;
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    min_packets = 48;
    lock_symbols = 100;
  endfunction
endclass
