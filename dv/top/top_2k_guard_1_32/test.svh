// =============================================================================
// test.svh : 2K QPSK 1/2 at guard 1/32
// =============================================================================

class top_2k_guard_1_32 extends cdm_mode_test;

  function new();
    super.new("top_2k_guard_1_32");
    mode = MODE_2K;
    guard = GUARD_1_32;
    bandwidth = BW_8MHZ;
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    min_packets = 24;
    lock_symbols = 150;
  endfunction
endclass
