// =============================================================================
// cdm_echo_acq_test.svh : acquisition through a 0 dB static echo
// =============================================================================

// 2K runs 64-QAM 2/3 and 8K runs 16-QAM 2/3, both at guard 1/4 and 30 dB C/N.
// Flagged packets are allowed, but no wrong, repeated or missing one.
class cdm_echo_acq_test extends cdm_channel_test;
  localparam real CN_DB = 30.0;
  localparam real FIRST_PACKET_LIMIT = 140.0;
  localparam int unsigned LOCK_AFTER_PACKET = 40;
  localparam int unsigned HOLD_SYMBOLS = 30;
  localparam int unsigned PACKETS = 24;

  function new(string name, mode_e mode, int unsigned delay);
    super.new(name);
    this.mode = mode;
    guard = GUARD_1_4;
    constellation = (mode == MODE_2K) ? CONST_64QAM : CONST_16QAM;
    rate = RATE_2_3;
    cn_db = CN_DB;
    echo_delays = '{delay};
    echo_amplitudes = '{1.0};
    first_packet_limit = FIRST_PACKET_LIMIT;
    lock_symbols = LOCK_AFTER_PACKET;
    hold_symbols = HOLD_SYMBOLS;
    lock_must_hold = 1'b1;
    clean = 1'b0;
    min_packets = PACKETS;
    watchdog_cycles = (mode == MODE_2K) ? 64'd24_000_000 : 64'd90_000_000;
  endfunction
endclass
