// =============================================================================
// test.svh : Doppler readout, two Rayleigh paths at 45 Hz, 8K
// =============================================================================

class top_8k_doppler_readout extends cdm_doppler_test;
  function new();
    super.new("top_8k_doppler_readout");
    record_fading = 1'b1;
    mode = MODE_8K;
    lock_symbols = 100;
    rayleigh_delays = '{0, 1000};
    rayleigh_dopplers = '{45.0, 45.0};
    check_readout = 1'b1;
  endfunction
endclass
