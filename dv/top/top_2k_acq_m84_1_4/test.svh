// =============================================================================
// test.svh : acquisition, -8.4 spacings, +50 ppm, guard 1/4
// =============================================================================

class top_2k_acq_m84_1_4 extends cdm_acq_case;
  function new();
    super.new("top_2k_acq_m84_1_4", GUARD_1_4, -8.4, 50.0, 3100);
  endfunction
endclass
