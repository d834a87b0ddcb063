// =============================================================================
// test.svh : acquisition, +8.4 spacings, -50 ppm, guard 1/32
// =============================================================================

class top_2k_acq_p84_1_32 extends cdm_acq_case;
  function new();
    super.new("top_2k_acq_p84_1_32", GUARD_1_32, 8.4, -50.0, 2345);
  endfunction
endclass
