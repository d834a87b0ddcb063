// =============================================================================
// test.svh : first path at 0 dB switched on Ng ahead of another
// =============================================================================

class top_2k_reading_512_0 extends cdm_switch_test;
  function new();
    super.new("top_2k_reading_512_0");
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    reading = 1'b1;
    first_db = 0.0;
    later_delays = '{512};
  endfunction
endclass
