// =============================================================================
// test.svh : phase noise of 20 Hz linewidth, 16-QAM
// =============================================================================

class top_2k_phase_noise extends cdm_channel_test;
  function new();
    super.new("top_2k_phase_noise");
    constellation = CONST_16QAM;
    phase_noise_hz = 20.0;
    cn_db = 30.0;
    lock_must_hold = 1'b0;
    clean = 1'b0;
    hold_symbols = 40;
    min_packets = 12;
    watchdog_cycles = 64'd24_000_000;
  endfunction
endclass
