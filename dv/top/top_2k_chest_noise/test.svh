// =============================================================================
// test.svh : channel estimate noise in AWGN against the model
// =============================================================================

class top_2k_chest_noise extends top_2k_budget_echo;
  localparam real CN_DB = 30.0;

  function new();
    super.new("top_2k_chest_noise");
  endfunction

  virtual function void channel(cdm_top_env env);
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
  endfunction
endclass
