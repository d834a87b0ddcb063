// =============================================================================
// test.svh : MER readout against the true MER, 2K 64-QAM flat channel
// =============================================================================

class top_2k_true_mer extends cdm_true_mer_test;
  function new();
    super.new("top_2k_true_mer");
    points = '{40.0, 35.0, 30.0, 25.0, 20.0};
    min_packets = 100;
  endfunction
endclass
