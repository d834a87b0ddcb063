// =============================================================================
// test.svh : acquisition, -7.5 spacings, +50 ppm, guard 1/32
// =============================================================================

class top_2k_acq_m75 extends cdm_acq_case;
  function new();
    super.new("top_2k_acq_m75", GUARD_1_32, -7.5, 50.0, 1234);
  endfunction
endclass
