// =============================================================================
// test.svh : 0 dB echo at 0.9 of the guard switched on while locked, 8K
// =============================================================================

class top_8k_sfn_on extends cdm_hold_test;
  function new();
    super.new("top_8k_sfn_on");
    mode = MODE_8K;
    constellation = CONST_64QAM;
    rate = RATE_2_3;
    lock_symbols = 100;
    switch_echo = 1'b1;
    switch_on = 1'b1;
    observe_symbols = 30.0;
    min_packets = 24;
  endfunction
endclass
