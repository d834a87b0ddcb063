// =============================================================================
// test.svh : Doppler readout, two Rayleigh paths at 180 Hz, 2K
// =============================================================================

class top_2k_doppler_readout_180 extends cdm_doppler_test;
  function new();
    super.new("top_2k_doppler_readout_180");
    record_fading = 1'b1;
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{180.0, 180.0};
    check_readout = 1'b1;
  endfunction
endclass
