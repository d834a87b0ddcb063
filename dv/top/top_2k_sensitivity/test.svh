// =============================================================================
// test.svh : post-Viterbi BER against C/N, 2K 64-QAM 2/3 guard 1/4
// =============================================================================

class top_2k_sensitivity extends cdm_sensitivity_test;
  function new();
    super.new("top_2k_sensitivity");
    points = '{17.8, 17.4, 17.0, 16.6, 16.2};
  endfunction
endclass
