// =============================================================================
// test.svh : top_8k_budget_held with its earlier channel-estimate figure
// =============================================================================

class top_8k_budget_held_floor extends top_8k_budget_held;
  function new();
    super.new("top_8k_budget_held_floor");
  endfunction
endclass
