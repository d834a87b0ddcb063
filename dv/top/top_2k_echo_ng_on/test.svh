// =============================================================================
// test.svh : 0 dB echo at exactly the guard length switched on while locked, 2K
// =============================================================================

class top_2k_echo_ng_on extends cdm_switch_test;
  function new();
    super.new("top_2k_echo_ng_on");
    path_switch = SWITCH_ECHO_ON;
    echo_guard_fraction = 1.0;
  endfunction
endclass
