// =============================================================================
// test.svh : acquisition through a 0 dB echo at 0.5 Ng (256 samples)
// =============================================================================

class top_2k_acq_echo_050 extends cdm_echo_acq_test;
  function new();
    super.new("top_2k_acq_echo_050", MODE_2K, 256);
  endfunction
endclass
