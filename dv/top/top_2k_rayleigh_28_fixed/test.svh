// =============================================================================
// test.svh : two Rayleigh paths at 28 Hz, fixed class, start at symbol 122
// =============================================================================

// The paths must be read at their spread of 250 samples, so check.py
// requires every window of a locked period to hold both inside its guard
// span.
class top_2k_rayleigh_28_fixed extends cdm_doppler_test;
  function new();
    super.new("top_2k_rayleigh_28_fixed");
    record_fading = 1'b1;
    constellation = CONST_16QAM;
    rate = RATE_2_3;
    rayleigh_delays = '{0, 250};
    rayleigh_dopplers = '{28.0, 28.0};
    first_symbol = 122;
    lead_samples = 734.53;
    follow_doppler = 1'b0;
    extra_address = '{TIM_CFG, ACQ_CFG, SAM_LOCK, TIM_LOCK};
    extra_value = '{32'h0000_8402, 32'h0001_14C0, 32'h0002_0200, 32'h0002_0010};
    hold_symbols = 300;
    min_packets = 300;
    extent_interval = 10;
    extent_first = 20.0;
  endfunction
endclass
