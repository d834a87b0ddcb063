// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.8 Ng (1638 samples)
// =============================================================================

class top_8k_acq_echo_080 extends cdm_echo_acq_test;
  function new();
    super.new("top_8k_acq_echo_080", MODE_8K, 1638);
  endfunction
endclass
