// =============================================================================
// test.svh : 2K 64-QAM rate 3/4
// =============================================================================

class top_2k_64qam_3_4 extends cdm_mode_test;

  function new();
    super.new("top_2k_64qam_3_4");
    mode = MODE_2K;
    guard = GUARD_1_4;
    bandwidth = BW_8MHZ;
    constellation = CONST_64QAM;
    rate = RATE_3_4;
    min_packets = 48;
    lock_symbols = 150;
  endfunction
endclass
