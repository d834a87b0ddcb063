// =============================================================================
// test.svh : 2K QPSK 1/2 in a 6 MHz channel
// =============================================================================

class top_2k_6mhz extends cdm_mode_test;

  function new();
    super.new("top_2k_6mhz");
    mode = MODE_2K;
    guard = GUARD_1_4;
    bandwidth = BW_6MHZ;
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    min_packets = 24;
    lock_symbols = 150;
  endfunction
endclass
