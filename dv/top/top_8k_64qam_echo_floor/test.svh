// =============================================================================
// test.svh : implementation MER of top_8k_64qam_echo against 61.5 dB
// =============================================================================

class top_8k_64qam_echo_floor extends top_8k_64qam_echo;
  function new();
    super.new("top_8k_64qam_echo_floor");
    floor_db = earlier_db;
  endfunction
endclass
