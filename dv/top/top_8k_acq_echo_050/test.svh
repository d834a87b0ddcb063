// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.5 Ng (1024 samples)
// =============================================================================

class top_8k_acq_echo_050 extends cdm_echo_acq_test;
  function new();
    super.new("top_8k_acq_echo_050", MODE_8K, 1024);
  endfunction
endclass
