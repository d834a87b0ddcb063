// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.6 Ng (307 samples)
// =============================================================================

class top_2k_acq_echo_060 extends cdm_echo_acq_test;
  function new();
    super.new("top_2k_acq_echo_060", MODE_2K, 307);
  endfunction
endclass
