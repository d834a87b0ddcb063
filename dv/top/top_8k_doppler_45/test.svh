// =============================================================================
// test.svh : 8K 16-QAM, two Rayleigh paths at 45 Hz, 0.4 of the Doppler bound
// =============================================================================

class top_8k_doppler_45 extends cdm_doppler_test;
  function new();
    super.new("top_8k_doppler_45");
    record_fading = 1'b1;
    mode = MODE_8K;
    constellation = CONST_16QAM;
    rayleigh_delays = '{0, 1000};
    rayleigh_dopplers = '{45.0, 45.0};
    lock_symbols = 100;
    hold_symbols = 150;
    min_packets = 150;
  endfunction
endclass
