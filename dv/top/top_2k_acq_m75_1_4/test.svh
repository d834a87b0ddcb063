// =============================================================================
// test.svh : acquisition, -7.5 spacings, -50 ppm, guard 1/4
// =============================================================================

class top_2k_acq_m75_1_4 extends cdm_acq_case;
  function new();
    super.new("top_2k_acq_m75_1_4", GUARD_1_4, -7.5, -50.0, 1500);
  endfunction
endclass
