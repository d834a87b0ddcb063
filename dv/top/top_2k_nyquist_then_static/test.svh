// =============================================================================
// test.svh : two paths fading at the grid's bound, then static in phase
// =============================================================================

// Two paths of 1/√2 at 0 and 250 samples fade at 1/(2·4·Ts), 446.4 Hz in 2K
// guard 1/4, for the first 16 transmitted symbols under the high class, and
// are static with equal phase from then on. Lock must come within 140
// symbols of reset, and every packet after it must be correct.
class top_2k_nyquist_then_static extends cdm_doppler_test;
  localparam real BOUND_HZ = 64.0e6 / 7.0 / (2.0 * 4.0 * 2560.0);

  function new();
    super.new("top_2k_nyquist_then_static");
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{BOUND_HZ, BOUND_HZ};
    rayleigh_power_db = -3.0103;
    static_from_symbol = 16;
    fixed_class = cdm_firmware::DOPPLER_HIGH;
    follow_doppler = 1'b0;
    lock_symbols = 140;
    clean_after_lock = 1'b1;
    extent_interval = 10;
    extent_first = 6.0;
    min_packets = 100;
  endfunction
endclass
