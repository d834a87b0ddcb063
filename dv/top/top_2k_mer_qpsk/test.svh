// =============================================================================
// test.svh : MER readout against the equalizer boundary, 2K QPSK
// =============================================================================

class top_2k_mer_qpsk extends cdm_mer_sweep_test;
  function new();
    super.new("top_2k_mer_qpsk");
    constellation = CONST_QPSK;
    rate = RATE_1_2;
    points = '{25.0};
    watchdog_cycles = 64'd12_000_000;
  endfunction
endclass
