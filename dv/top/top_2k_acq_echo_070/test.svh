// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.7 Ng (358 samples)
// =============================================================================

class top_2k_acq_echo_070 extends cdm_echo_acq_test;
  function new();
    super.new("top_2k_acq_echo_070", MODE_2K, 358);
  endfunction
endclass
