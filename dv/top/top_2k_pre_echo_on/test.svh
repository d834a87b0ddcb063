// =============================================================================
// test.svh : path 6 dB weaker switched on ahead of the main path while locked
// =============================================================================

class top_2k_pre_echo_on extends cdm_switch_test;
  function new();
    super.new("top_2k_pre_echo_on");
    path_switch = SWITCH_PRE_ECHO_ON;
    pre_echo_fraction = 0.4;
  endfunction
endclass
