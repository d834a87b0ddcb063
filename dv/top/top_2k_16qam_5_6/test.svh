// =============================================================================
// test.svh : 2K 16-QAM rate 5/6
// =============================================================================

class top_2k_16qam_5_6 extends cdm_mode_test;

  function new();
    super.new("top_2k_16qam_5_6");
    mode = MODE_2K;
    guard = GUARD_1_4;
    bandwidth = BW_8MHZ;
    constellation = CONST_16QAM;
    rate = RATE_5_6;
    min_packets = 48;
    lock_symbols = 150;
  endfunction
endclass
