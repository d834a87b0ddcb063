// =============================================================================
// test.svh : implementation MER, 8K 64-QAM through a 0 dB echo at 0.9 Ng
// =============================================================================

class top_8k_64qam_echo extends top_2k_64qam_echo;
  function new(string name = "top_8k_64qam_echo");
    super.new(name);
    mode = MODE_8K;
    echo_delay = 1843;
    lock_symbols = 100;
    earlier_db = 61.5;
    watchdog_cycles = 64'd40_000_000;
  endfunction
endclass
