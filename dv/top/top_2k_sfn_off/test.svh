// =============================================================================
// test.svh : 0 dB echo at 0.9 of the guard switched off while locked, 2K
// =============================================================================

class top_2k_sfn_off extends cdm_hold_test;
  function new();
    super.new("top_2k_sfn_off");
    constellation = CONST_64QAM;
    rate = RATE_2_3;
    switch_echo = 1'b1;
    switch_on = 1'b0;
    min_packets = 24;
  endfunction
endclass
