// =============================================================================
// test.svh : 0 dB echo at 0.9 of the guard switched on while locked, 2K
// =============================================================================

class top_2k_sfn_on extends cdm_switch_test;
  function new();
    super.new("top_2k_sfn_on");
    path_switch = SWITCH_ECHO_ON;
    echo_guard_fraction = 0.9;
  endfunction
endclass
