// =============================================================================
// test.svh : MER readout against the true MER, 2K 0 dB echo at 0.9 Ng
// =============================================================================

class top_2k_true_mer_echo extends cdm_true_mer_test;
  function new();
    super.new("top_2k_true_mer_echo");
    echo_delay = 461;
    points = '{40.0, 35.0, 30.0, 25.0, 20.0};
    min_packets = 100;
  endfunction
endclass
