// =============================================================================
// test.svh : one whole symbol removed from the ADC stream while locked, 8K 64-QAM
// =============================================================================

class top_8k_symbol_removed extends cdm_switch_test;
  function new();
    super.new("top_8k_symbol_removed");
    mode = MODE_8K;
    lock_symbols = 100;
    constellation = CONST_64QAM;
    rate = RATE_7_8;
    observe_symbols = 20.0;
    remove = 1'b1;
  endfunction
endclass
