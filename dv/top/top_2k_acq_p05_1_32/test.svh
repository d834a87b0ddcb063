// =============================================================================
// test.svh : acquisition, half a spacing, +50 ppm, guard 1/32
// =============================================================================

class top_2k_acq_p05_1_32 extends cdm_acq_case;
  function new();
    super.new("top_2k_acq_p05_1_32", GUARD_1_32, 0.5, 50.0, 611);
  endfunction
endclass
