// =============================================================================
// test.svh : two Rayleigh paths at 10 Hz, reset lock settings, 8K 64-QAM
// =============================================================================

class top_8k_rayleigh_10_hold extends cdm_doppler_test;
  function new();
    super.new("top_8k_rayleigh_10_hold");
    record_fading = 1'b1;
    mode = MODE_8K;
    constellation = CONST_64QAM;
    rate = RATE_2_3;
    lock_symbols = 100;
    rayleigh_delays = '{0, 1000};
    rayleigh_dopplers = '{10.0, 10.0};
    follow_doppler = 1'b0;
    hold_symbols = 150;
    min_packets = 150;
  endfunction
endclass
