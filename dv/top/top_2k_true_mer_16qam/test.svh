// =============================================================================
// test.svh : MER readout against the true MER, 2K 16-QAM at 30 dB C/N
// =============================================================================

class top_2k_true_mer_16qam extends cdm_true_mer_test;
  function new();
    super.new("top_2k_true_mer_16qam");
    constellation = CONST_16QAM;
    rate = RATE_1_2;
    points = '{30.0};
  endfunction
endclass
