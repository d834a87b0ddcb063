// =============================================================================
// test.svh : MER readout against the true MER, 2K QPSK at 25 dB C/N
// =============================================================================

class top_2k_true_mer_qpsk extends cdm_true_mer_test;
  function new();
    super.new("top_2k_true_mer_qpsk");
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    points = '{25.0};
  endfunction
endclass
