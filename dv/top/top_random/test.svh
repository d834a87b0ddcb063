// =============================================================================
// test.svh : transmission parameters drawn from the seed
// =============================================================================

class top_random extends cdm_mode_test;

  function new();
    super.new("top_random");
  endfunction

  virtual function void configure(cdm_tx_config config_h);
    cdm_rng rng = new(env.seed * 1000 + 17);
    mode = mode_e'(rng.below(2));
    guard = guard_e'(rng.below(4));
    constellation = const_e'(rng.below(3));
    rate = rate_e'(rng.below(5));
    bandwidth = bandwidth_e'(rng.below(4));
    lock_symbols = (mode == MODE_8K) ? 100 : 150;
    min_packets = (mode == MODE_8K) ? 48 : 24;
    config_h.payload_seed = 32'(env.seed);
    super.configure(config_h);
  endfunction
endclass
