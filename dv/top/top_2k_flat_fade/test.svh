// =============================================================================
// test.svh : 20 dB flat fade of 10 symbols at 30 dB C/N while locked, 2K
// =============================================================================

class top_2k_flat_fade extends cdm_switch_test;
  function new();
    super.new("top_2k_flat_fade");
    fade_db = 20.0;
    fade_symbols = 10;
  endfunction
endclass
