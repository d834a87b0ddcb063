// =============================================================================
// test.svh : echo 20 dB down at 0.1 of the guard switched on while locked
// =============================================================================

class top_2k_weak_echo_on extends cdm_switch_test;
  function new();
    super.new("top_2k_weak_echo_on");
    path_switch = SWITCH_ECHO_ON;
    echo_guard_fraction = 0.1;
    echo_db = -20.0;
  endfunction
endclass
