// =============================================================================
// test.svh : first of three equal paths at 0, 250 and 500 switched on
// =============================================================================

class top_2k_reading_three extends cdm_switch_test;
  function new();
    super.new("top_2k_reading_three");
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    reading = 1'b1;
    later_delays = '{250, 500};
  endfunction
endclass
