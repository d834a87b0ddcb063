// =============================================================================
// test.svh : two Rayleigh paths at the slanted grid's Doppler bound
// =============================================================================

// Lock is only reported at the bound. Every delivered packet must be correct
// or flagged, with gaps only at a decoder restart or a fall of o_lock, every
// lock period must carry the multiplex's packet rate, and at least 12 packets
// must emerge, correct or flagged, in the 150 symbols after reset.
class top_2k_rayleigh_nyquist extends cdm_rayleigh_case;
  function new();
    super.new("top_2k_rayleigh_nyquist", 64.0e6 / 7.0 / (2.0 * 4.0 * 2560.0), 1'b0);
    lock_required = 1'b0;
    check_lock_periods = 1'b1;
  endfunction
endclass
