// =============================================================================
// test.svh : carrier step while locked under the moderate class
// =============================================================================

class top_2k_detector_moderate extends cdm_doppler_test;
  function new();
    super.new("top_2k_detector_moderate");
    fixed_class = cdm_firmware::DOPPLER_MODERATE;
    carrier_step = 1'b1;
  endfunction
endclass
