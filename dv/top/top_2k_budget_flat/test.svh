// =============================================================================
// test.svh : numeric budget at each unit boundary, flat channel
// =============================================================================

class top_2k_budget_flat extends top_2k_budget_echo;
  function new();
    super.new("top_2k_budget_flat");
  endfunction

  virtual function void channel(cdm_top_env env);
  endfunction
endclass
