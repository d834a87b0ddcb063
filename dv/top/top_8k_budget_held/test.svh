// =============================================================================
// test.svh : numeric budget with the tuner gain held after lock, 8K
// =============================================================================

class top_8k_budget_held extends top_2k_budget_held;
  function new(string name = "top_8k_budget_held");
    super.new(name);
    mode = MODE_8K;
    echo_delay = 1843;
    watchdog_cycles = 64'd40_000_000;
  endfunction
endclass
