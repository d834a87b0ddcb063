// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.9 Ng (1843 samples)
// =============================================================================

class top_8k_acq_echo_090 extends cdm_echo_acq_test;
  function new();
    super.new("top_8k_acq_echo_090", MODE_8K, 1843);
  endfunction
endclass
