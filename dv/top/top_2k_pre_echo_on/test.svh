// =============================================================================
// test.svh : path 6 dB weaker switched on ahead of the main path while locked
// =============================================================================

class top_2k_pre_echo_on extends cdm_doppler_test;
  function new();
    super.new("top_2k_pre_echo_on");
    constellation = CONST_64QAM;
    rate = RATE_2_3;
    follow_doppler = 1'b0;
    path_switch = SWITCH_PRE_ECHO_ON;
    pre_echo_fraction = 0.4;
    min_packets = 24;
  endfunction
endclass
