// =============================================================================
// test.svh : tuner phase noise of 2 Hz Lorentzian linewidth, 8K 16-QAM
// =============================================================================

class top_8k_lorentz_2hz extends cdm_hold_test;
  function new();
    super.new("top_8k_lorentz_2hz");
    mode = MODE_8K;
    guard = GUARD_1_32;
    constellation = CONST_16QAM;
    rate = RATE_2_3;
    phase_noise_hz = 2.0;
    lock_symbols = 100;
    hold_symbols = 60;
    clean = 1'b1;
    min_packets = 100;
  endfunction
endclass
