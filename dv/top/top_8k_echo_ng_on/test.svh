// =============================================================================
// test.svh : 0 dB echo at exactly the guard length switched on while locked, 8K
// =============================================================================

class top_8k_echo_ng_on extends cdm_switch_test;
  function new();
    super.new("top_8k_echo_ng_on");
    mode = MODE_8K;
    lock_symbols = 100;
    observe_symbols = 30.0;
    path_switch = SWITCH_ECHO_ON;
    echo_guard_fraction = 1.0;
  endfunction
endclass
