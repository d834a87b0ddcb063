// =============================================================================
// test.svh : carrier step while locked under the high class, 0.4 of the Doppler bound
// =============================================================================

class top_2k_detector_fast extends cdm_doppler_test;
  function new();
    super.new("top_2k_detector_fast");
    fixed_class = cdm_firmware::DOPPLER_HIGH;
    carrier_step = 1'b1;
  endfunction
endclass
