// =============================================================================
// test.svh : 8K guard 1/32 at -100 ppm, tuner on its own oscillator
// =============================================================================

class top_8k_tuner_m100 extends cdm_hold_test;
  function new();
    super.new("top_8k_tuner_m100");
    mode = MODE_8K;
    guard = GUARD_1_32;
    cn_db = -1.0;
    sampling_ppm = -100.0;
    tuner_oscillator = 1'b1;
    lock_symbols = 80;
    hold_symbols = 30;
    clean = 1'b1;
    min_packets = 24;
  endfunction
endclass
