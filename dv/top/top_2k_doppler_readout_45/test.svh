// =============================================================================
// test.svh : Doppler readout, two Rayleigh paths at 45 Hz, 2K
// =============================================================================

class top_2k_doppler_readout_45 extends cdm_doppler_test;
  function new();
    super.new("top_2k_doppler_readout_45");
    record_fading = 1'b1;
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{45.0, 45.0};
    check_readout = 1'b1;
  endfunction
endclass
