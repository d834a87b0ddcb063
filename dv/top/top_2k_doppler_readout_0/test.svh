// =============================================================================
// test.svh : Doppler readout, two Rayleigh paths at 0 Hz, 2K
// =============================================================================

class top_2k_doppler_readout_0 extends cdm_doppler_test;
  function new();
    super.new("top_2k_doppler_readout_0");
    record_fading = 1'b1;
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{0.0, 0.0};
    check_readout = 1'b1;
  endfunction
endclass
