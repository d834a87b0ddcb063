// =============================================================================
// test.svh : two Rayleigh paths at 99 Hz, moderate class, 2K 64-QAM
// =============================================================================

// Each path is a sum of 24 sinusoids. The moderate class is written with the
// set-up, followed by the acquisition and timing settings below.
class top_2k_rayleigh_99_moderate extends cdm_doppler_test;
  function new();
    super.new("top_2k_rayleigh_99_moderate");
    record_fading = 1'b1;
    constellation = CONST_64QAM;
    rate = RATE_2_3;
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{99.0, 99.0};
    rayleigh_oscillators = 24;
    fixed_class = cdm_firmware::DOPPLER_MODERATE;
    follow_doppler = 1'b0;
    extra_address = '{TIM_CFG, ACQ_CFG, SAM_LOCK, TIM_LOCK};
    extra_value = '{32'h0000_8402, 32'h0001_14C0, 32'h0002_0200, 32'h0002_0010};
    hold_symbols = 300;
    flagged_limit = 0.02;
    min_packets = 300;
  endfunction
endclass
