// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.95 Ng (486 samples)
// =============================================================================

class top_2k_acq_echo_095 extends cdm_echo_acq_test;
  function new();
    super.new("top_2k_acq_echo_095", MODE_2K, 486);
  endfunction
endclass
