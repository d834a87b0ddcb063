// =============================================================================
// test.svh : 0 dB echo at 0.9 of the guard switched on while locked, 8K
// =============================================================================

class top_8k_sfn_on extends cdm_switch_test;
  function new();
    super.new("top_8k_sfn_on");
    mode = MODE_8K;
    lock_symbols = 100;
    observe_symbols = 30.0;
    path_switch = SWITCH_ECHO_ON;
    echo_guard_fraction = 0.9;
  endfunction
endclass
