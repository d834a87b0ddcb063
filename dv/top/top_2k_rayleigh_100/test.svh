// =============================================================================
// test.svh : two Rayleigh paths at 100 Hz Doppler, 16-QAM
// =============================================================================

class top_2k_rayleigh_100 extends cdm_rayleigh_case;
  function new();
    super.new("top_2k_rayleigh_100", 100.0, 1'b1);
  endfunction
endclass
