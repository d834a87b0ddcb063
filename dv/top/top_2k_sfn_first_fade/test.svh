// =============================================================================
// test.svh : two Rayleigh paths 0.8 of the guard apart at 20 Hz, 16-QAM
// =============================================================================

class top_2k_sfn_first_fade extends cdm_doppler_test;
  function new();
    super.new("top_2k_sfn_first_fade");
    record_fading = 1'b1;
    constellation = CONST_16QAM;
    rayleigh_delays = '{0, 410};
    rayleigh_dopplers = '{20.0, 20.0};
    hold_symbols = 300;
    min_packets = 300;
  endfunction
endclass
