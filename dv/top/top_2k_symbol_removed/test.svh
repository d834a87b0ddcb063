// =============================================================================
// test.svh : one whole symbol removed from the ADC stream while locked, 2K QPSK
// =============================================================================

class top_2k_symbol_removed extends cdm_switch_test;
  function new();
    super.new("top_2k_symbol_removed");
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    remove = 1'b1;
  endfunction
endclass
