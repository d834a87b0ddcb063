// =============================================================================
// test.svh : 0 dB echo at exactly the guard length switched on while locked, 2K
// =============================================================================

class top_2k_echo_ng_on extends cdm_doppler_test;
  function new();
    super.new("top_2k_echo_ng_on");
    constellation = CONST_64QAM;
    rate = RATE_2_3;
    follow_doppler = 1'b0;
    path_switch = SWITCH_ECHO_ON;
    echo_guard_fraction = 1.0;
    min_packets = 24;
  endfunction
endclass
