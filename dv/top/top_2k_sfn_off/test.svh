// =============================================================================
// test.svh : 0 dB echo at 0.9 of the guard switched off while locked, 2K
// =============================================================================

class top_2k_sfn_off extends cdm_switch_test;
  function new();
    super.new("top_2k_sfn_off");
    path_switch = SWITCH_ECHO_OFF;
    echo_guard_fraction = 0.9;
  endfunction
endclass
