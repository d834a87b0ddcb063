// =============================================================================
// test.svh : acquisition, half a spacing, -50 ppm
// =============================================================================

class top_2k_acq_p05 extends cdm_acq_case;
  function new();
    super.new("top_2k_acq_p05", GUARD_1_4, 0.5, -50.0, 1900);
  endfunction
endclass
