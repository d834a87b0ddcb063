// =============================================================================
// test.svh : MER readout against the true MER, 2K 6 dB echo at 0.3 Ng
// =============================================================================

class top_2k_true_mer_echo6 extends cdm_true_mer_test;
  function new();
    super.new("top_2k_true_mer_echo6");
    echo_delay = 154;
    echo_amplitude = 0.501187;
    points = '{30.0, 25.0, 20.0};
    min_packets = 100;
  endfunction
endclass
