// =============================================================================
// test.svh : MER from lock through an echo at 460.8, start at symbol 246
// =============================================================================

class top_2k_lock_mer_start_246 extends top_2k_image_lock_mer;
  function new();
    super.new("top_2k_lock_mer_start_246");
    first_symbol = 246;
    lead_samples = 2505.25;
  endfunction
endclass
