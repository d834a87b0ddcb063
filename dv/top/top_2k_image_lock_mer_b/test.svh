// =============================================================================
// test.svh : MER from lock after a reading on the image, echo phase 0.67
// =============================================================================

class top_2k_image_lock_mer_b extends top_2k_image_lock_mer;
  function new();
    super.new("top_2k_image_lock_mer_b");
    echo_phase_rad = 0.67;
  endfunction
endclass
