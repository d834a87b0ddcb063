// =============================================================================
// test.svh : implementation MER of top_2k_64qam_echo against 60.9 dB
// =============================================================================

class top_2k_64qam_echo_floor extends top_2k_64qam_echo;
  function new();
    super.new("top_2k_64qam_echo_floor");
    floor_db = earlier_db;
  endfunction
endclass
