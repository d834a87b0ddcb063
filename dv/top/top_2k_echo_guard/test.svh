// =============================================================================
// test.svh : 0 dB echo at exactly the guard length
// =============================================================================

class top_2k_echo_guard extends cdm_channel_test;
  function new();
    super.new("top_2k_echo_guard");
    echo_delays = '{512};
    echo_amplitudes = '{1.0};
    watchdog_cycles = 64'd20_000_000;
  endfunction
endclass
