// =============================================================================
// test.svh : two Rayleigh paths at the slanted grid's Doppler bound
// =============================================================================

class top_2k_rayleigh_nyquist extends cdm_rayleigh_case;
  function new();
    super.new("top_2k_rayleigh_nyquist", 64.0e6 / 7.0 / (2.0 * 4.0 * 2560.0), 1'b0);
  endfunction
endclass
