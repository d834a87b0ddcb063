// =============================================================================
// test.svh : Doppler readout of a static channel at 15 dB C/N
// =============================================================================

class top_2k_doppler_static extends cdm_doppler_test;
  function new();
    super.new("top_2k_doppler_static");
    record_fading = 1'b1;
    cn_db = 15.0;
    readout_below_class = cdm_firmware::DOPPLER_MODERATE;
  endfunction
endclass
