// =============================================================================
// test.svh : two Rayleigh paths at 180 Hz, 0.4 of the Doppler bound, QPSK
// =============================================================================

class top_2k_doppler_180 extends cdm_doppler_test;
  function new();
    super.new("top_2k_doppler_180");
    record_fading = 1'b1;
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{180.0, 180.0};
    hold_symbols = 300;
    flagged_limit = 0.02;
    min_packets = 150;
  endfunction
endclass
