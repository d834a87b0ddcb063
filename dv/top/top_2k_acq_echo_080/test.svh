// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.8 Ng (410 samples)
// =============================================================================

class top_2k_acq_echo_080 extends cdm_echo_acq_test;
  function new();
    super.new("top_2k_acq_echo_080", MODE_2K, 410);
  endfunction
endclass
