// =============================================================================
// test.svh : two Rayleigh paths at the slanted grid's Doppler bound
// =============================================================================

// Reported only. Lock may come and go, but every packet must be correct or
// flagged, every lock period must carry the multiplex's packet rate, and the
// run must end. The bound 1/(2·4·Ts) is 446.4 Hz in 2K guard 1/4.
class top_2k_rayleigh_nyquist extends cdm_doppler_test;
  localparam real BOUND_HZ = 64.0e6 / 7.0 / (2.0 * 4.0 * 2560.0);

  function new();
    super.new("top_2k_rayleigh_nyquist");
    record_fading = 1'b1;
    constellation = CONST_16QAM;
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{BOUND_HZ, BOUND_HZ};
    lock_required = 1'b0;
    check_lock_periods = 1'b1;
    run_symbols = 150;
  endfunction
endclass
