// =============================================================================
// test.svh : two Rayleigh paths at 100 Hz Doppler, 16-QAM
// =============================================================================

class top_2k_rayleigh_100 extends cdm_doppler_test;
  function new();
    super.new("top_2k_rayleigh_100");
    record_fading = 1'b1;
    constellation = CONST_16QAM;
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{100.0, 100.0};
    hold_symbols = 300;
    flagged_limit = 0.01;
    min_packets = 300;
  endfunction
endclass
