// =============================================================================
// test.svh : 8K MER from lock after a reading on the image, echo at 1843.2
// =============================================================================

// Acquisition reads this start on the Nu/3 image of the profile period (span
// 889), and the reading check later moves the anchor to the true paths. The
// acquisition and lock settings are those of top_2k_image_lock_mer.
class top_8k_image_lock_mer extends cdm_echo_start_test;
  function new();
    super.new("top_8k_image_lock_mer");
    mode = MODE_8K;
    echo_delay = 1843.2;
    echo_phase_rad = 2.76;
    first_symbol = 51;
    lead_samples = 8500.25;
    extra_address = '{ACQ_CFG, CAR_LOCK, SAM_LOCK, TIM_LOCK, TIM_CFG};
    extra_value = '{32'h0001_14C0, 32'h0004_0400, 32'h0002_0200, 32'h0002_0010, 32'h0000_1410};
    lock_limit = 80.0;
    record_cells = 1'b1;
  endfunction
endclass
