// =============================================================================
// test.svh : MER from lock after a reading on the image, echo at 460.8
// =============================================================================

// Acquisition reads this start on the Nu/3 image of the profile period (span
// 223), and the reading check later moves the anchor to the true paths.
class top_2k_image_lock_mer extends cdm_echo_start_test;
  function new(string name = "top_2k_image_lock_mer");
    super.new(name);
    mode = MODE_2K;
    echo_delay = 460.8;
    echo_phase_rad = -0.0132;
    first_symbol = 51;
    lead_samples = 1294.25;
    extra_address = '{ACQ_CFG, CAR_LOCK, SAM_LOCK, TIM_LOCK, TIM_CFG};
    extra_value = '{32'h0001_14C0, 32'h0004_0400, 32'h0002_0200, 32'h0002_0010, 32'h0000_1410};
    lock_limit = 140.0;
    record_cells = 1'b1;
  endfunction
endclass
