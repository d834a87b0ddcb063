// =============================================================================
// test.svh : two Rayleigh paths at 30 Hz, reset lock settings, 2K 64-QAM
// =============================================================================

class top_2k_rayleigh_30_hold extends cdm_doppler_test;
  function new();
    super.new("top_2k_rayleigh_30_hold");
    record_fading = 1'b1;
    constellation = CONST_64QAM;
    rate = RATE_2_3;
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{30.0, 30.0};
    follow_doppler = 1'b0;
    hold_symbols = 300;
    min_packets = 300;
  endfunction
endclass
