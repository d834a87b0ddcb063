// =============================================================================
// test.svh : tuner phase noise of 2 Hz Lorentzian linewidth, 2K 64-QAM 2/3
// =============================================================================

class top_2k_lorentz_2hz extends cdm_hold_test;
  function new();
    super.new("top_2k_lorentz_2hz");
    constellation = CONST_64QAM;
    rate = RATE_2_3;
    phase_noise_hz = 2.0;
    first_packet_limit = 140.0;
    hold_symbols = 300;
    clean = 1'b1;
    min_packets = 300;
  endfunction
endclass
