// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.95 Ng (1946 samples)
// =============================================================================

class top_8k_acq_echo_095 extends cdm_echo_acq_test;
  function new();
    super.new("top_8k_acq_echo_095", MODE_8K, 1946);
  endfunction
endclass
