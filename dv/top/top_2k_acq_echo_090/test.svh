// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.9 Ng (461 samples)
// =============================================================================

class top_2k_acq_echo_090 extends cdm_echo_acq_test;
  function new();
    super.new("top_2k_acq_echo_090", MODE_2K, 461);
  endfunction
endclass
