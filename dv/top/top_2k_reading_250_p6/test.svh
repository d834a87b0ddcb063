// =============================================================================
// test.svh : first path at +6 dB switched on 250 samples ahead of another
// =============================================================================

class top_2k_reading_250_p6 extends cdm_switch_test;
  function new();
    super.new("top_2k_reading_250_p6");
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    reading = 1'b1;
    first_db = 6.0;
    later_delays = '{250};
  endfunction
endclass
