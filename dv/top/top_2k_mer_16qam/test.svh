// =============================================================================
// test.svh : MER readout against the equalizer boundary, 2K 16-QAM
// =============================================================================

class top_2k_mer_16qam extends cdm_mer_sweep_test;
  function new();
    super.new("top_2k_mer_16qam");
    constellation = CONST_16QAM;
    rate = RATE_1_2;
    points = '{30.0};
    watchdog_cycles = 64'd12_000_000;
  endfunction
endclass
