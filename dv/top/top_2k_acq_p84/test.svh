// =============================================================================
// test.svh : acquisition, +8.4 spacings, +50 ppm, guard detected
// =============================================================================

class top_2k_acq_p84 extends cdm_acq_case;
  function new();
    super.new("top_2k_acq_p84", GUARD_1_4, 8.4, 50.0, 0);
  endfunction
endclass
