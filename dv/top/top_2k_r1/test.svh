// =============================================================================
// test.svh : paths at 40 and 501 samples, window settles
// =============================================================================

class top_2k_r1 extends cdm_channel_test;
  function new();
    super.new("top_2k_r1");
    main_gain = 0.0;
    echo_delays = '{40, 501};
    echo_amplitudes = '{1.0, 1.0};
    hold_symbols = 40;
    watchdog_cycles = 64'd24_000_000;
  endfunction
endclass
