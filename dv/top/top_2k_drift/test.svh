// =============================================================================
// test.svh : tuner drift of 0.15 spacing over the locked interval
// =============================================================================

class top_2k_drift extends cdm_channel_test;
  function new();
    super.new("top_2k_drift");
    carrier_offset = 0.1;
    drift_per_symbol = 0.0025;
    hold_symbols = 60;
    watchdog_cycles = 64'd24_000_000;
  endfunction
endclass
