// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.6 Ng (1229 samples)
// =============================================================================

class top_8k_acq_echo_060 extends cdm_echo_acq_test;
  function new();
    super.new("top_8k_acq_echo_060", MODE_8K, 1229);
  endfunction
endclass
