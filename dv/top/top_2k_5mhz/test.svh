// =============================================================================
// test.svh : 2K QPSK 1/2 in a 5 MHz channel
// =============================================================================

class top_2k_5mhz extends cdm_mode_test;

  function new();
    super.new("top_2k_5mhz");
    mode = MODE_2K;
    guard = GUARD_1_4;
    bandwidth = BW_5MHZ;
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    min_packets = 24;
    lock_symbols = 150;
  endfunction
endclass
