// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.7 Ng (1434 samples)
// =============================================================================

class top_8k_acq_echo_070 extends cdm_echo_acq_test;
  function new();
    super.new("top_8k_acq_echo_070", MODE_8K, 1434);
  endfunction
endclass
