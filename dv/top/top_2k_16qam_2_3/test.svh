// =============================================================================
// test.svh : 2K 16-QAM rate 2/3
// =============================================================================

class top_2k_16qam_2_3 extends cdm_mode_test;

  function new();
    super.new("top_2k_16qam_2_3");
    mode = MODE_2K;
    guard = GUARD_1_4;
    bandwidth = BW_8MHZ;
    constellation = CONST_16QAM;
    rate = RATE_2_3;
    min_packets = 48;
    lock_symbols = 150;
  endfunction
endclass
