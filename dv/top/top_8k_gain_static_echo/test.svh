// =============================================================================
// test.svh : gain changes after FILL, 8K 0 dB echo at 0.9 Ng
// =============================================================================

class top_8k_gain_static_echo extends top_2k_gain_static;
  function new();
    super.new("top_8k_gain_static_echo");
    mode = MODE_8K;
    echo_delay = 1843;
    hold_symbols = 24;
    watchdog_cycles = 64'd60_000_000;
  endfunction
endclass
