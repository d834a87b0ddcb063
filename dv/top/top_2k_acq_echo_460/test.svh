// =============================================================================
// test.svh : acquisition through a 0 dB echo at 460 samples
// =============================================================================

class top_2k_acq_echo_460 extends cdm_echo_acq_test;
  function new();
    super.new("top_2k_acq_echo_460", MODE_2K, 460);
  endfunction
endclass
