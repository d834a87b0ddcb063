// =============================================================================
// test.svh : acquisition through a 0 dB echo at 460.8 samples from symbol 51
// =============================================================================

class top_2k_acq_echo_461_start extends cdm_echo_start_test;
  function new();
    super.new("top_2k_acq_echo_461_start");
    mode = MODE_2K;
    echo_delay = 460.8;
    echo_phase_rad = 0.67;
    first_symbol = 51;
    lead_samples = 1294.25;
    extra_address = '{ACQ_CFG, CAR_LOCK, SAM_LOCK, TIM_LOCK, TIM_CFG};
    extra_value = '{32'h0001_14C0, 32'h0004_0400, 32'h0002_0200, 32'h0002_0010, 32'h0000_1410};
    lock_limit = 140.0;
    first_packet_limit = 140.0;
  endfunction
endclass
