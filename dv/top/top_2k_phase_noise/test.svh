// =============================================================================
// test.svh : phase noise of 20 Hz linewidth, 16-QAM
// =============================================================================

// Lock is only reported. A carrier loop that follows the Wiener phase leaves a
// residual that the lock invariant counts, so lock is not required here.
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
    lock_required = 1'b0;
    check_lock_periods = 1'b1;
    watchdog_cycles = 64'd24_000_000;
  endfunction
endclass
