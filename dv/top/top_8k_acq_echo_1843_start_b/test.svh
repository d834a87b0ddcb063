// =============================================================================
// test.svh : 8K acquisition through a 0 dB echo at 1843.2 samples, start b
// =============================================================================

// The specification gives no acquisition time in 8K, so lock is waited for
// over 80 symbols, more than three times what the integer echo cases take.
class top_8k_acq_echo_1843_start_b extends cdm_echo_start_test;
  function new();
    super.new("top_8k_acq_echo_1843_start_b");
    mode = MODE_8K;
    echo_delay = 1843.2;
    echo_phase_rad = -1.26;
    lead_samples = 5422.25;
    lock_limit = 80.0;
  endfunction
endclass
