// =============================================================================
// cdm_cover_pkg.sv : cover points of the verification plan
// =============================================================================

package cdm_cover_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;

  // ===========================================================================
  // Event codes
  // ===========================================================================
  typedef enum int {
    APB_CAUSE_UNMAPPED,
    APB_CAUSE_TABLE_LENGTH,
    APB_CAUSE_ILLEGAL_VALUE,
    APB_CAUSE_READ_ONLY_TABLE,
    APB_CAUSE_BANK_TIMEOUT
  } apb_cause_e;

  typedef enum int {
    LOCK_EVENT_RESTART_AGC,
    LOCK_EVENT_RESTART_CP,
    LOCK_EVENT_RESTART_INT,
    LOCK_EVENT_RESTART_LOOP,
    LOCK_EVENT_RESTART_FILL,
    LOCK_EVENT_RESTART_SYNC,
    LOCK_EVENT_RELOCK,
    LOCK_EVENT_SYNC_LOSS,
    LOCK_EVENT_RETUNE
  } lock_event_e;

  typedef enum int {
    FIFO_EVENT_EMPTY,
    FIFO_EVENT_FULL,
    FIFO_EVENT_DROP,
    FIFO_EVENT_FLUSH_IN_PACKET
  } fifo_event_e;

  typedef enum int {
    CARRIER_DATA,
    CARRIER_SCATTERED_PILOT,
    CARRIER_CONTINUAL_PILOT
  } carrier_kind_e;

  // Sampling offset classes of the bandwidth cover point
  localparam int PPM_MINUS_100 = -1;
  localparam int PPM_ZERO = 0;
  localparam int PPM_PLUS_100 = 1;
  localparam int PPM_OTHER = 2;

  function automatic int ppm_class(real ppm);
    if (ppm == 0.0) return PPM_ZERO;
    if (ppm <= -99.5 && ppm >= -100.5) return PPM_MINUS_100;
    if (ppm >= 99.5 && ppm <= 100.5) return PPM_PLUS_100;
    return PPM_OTHER;
  endfunction

  // Index of a register in the register map, or -1
  function automatic int register_index(int unsigned offset);
    foreach (REG_OFFSET[i]) if (REG_OFFSET[i] == offset) return i;
    return -1;
  endfunction

  // ===========================================================================
  // Cover groups
  // ===========================================================================
  class cdm_cover;
    mode_e       mode;
    guard_e      guard;
    const_e      constellation;
    rate_e       rate;
    bandwidth_e  bandwidth;
    int          offset_class;

    int          entry;
    bit          write;
    int unsigned waits;
    apb_cause_e  cause;

    int unsigned state;
    lock_event_e lock_event;

    bit          overrun;
    bit          erased;
    int unsigned corrected;
    int unsigned group_phase;
    fifo_event_e fifo_event;
    carrier_kind_e carrier_kind;

    // -------------------------------------------------------------------------
    // Transmission parameters, once per correct packet
    // -------------------------------------------------------------------------
    covergroup cg_mode_guard;
      mode: coverpoint mode {bins mode_2k = {MODE_2K}; bins mode_8k = {MODE_8K};}
      guard: coverpoint guard {
        bins guard_1_32 = {GUARD_1_32};
        bins guard_1_16 = {GUARD_1_16};
        bins guard_1_8 = {GUARD_1_8};
        bins guard_1_4 = {GUARD_1_4};
      }
      mode_x_guard: cross mode, guard;
    endgroup

    covergroup cg_constellation_rate;
      constellation: coverpoint constellation {
        bins qpsk = {CONST_QPSK};
        bins qam16 = {CONST_16QAM};
        bins qam64 = {CONST_64QAM};
      }
      rate: coverpoint rate {
        bins rate_1_2 = {RATE_1_2};
        bins rate_2_3 = {RATE_2_3};
        bins rate_3_4 = {RATE_3_4};
        bins rate_5_6 = {RATE_5_6};
        bins rate_7_8 = {RATE_7_8};
      }
      constellation_x_rate: cross constellation, rate;
    endgroup

    covergroup cg_bandwidth_offset;
      bandwidth: coverpoint bandwidth {
        bins mhz_5 = {BW_5MHZ};
        bins mhz_6 = {BW_6MHZ};
        bins mhz_7 = {BW_7MHZ};
        bins mhz_8 = {BW_8MHZ};
      }
      offset: coverpoint offset_class {
        bins ppm_minus_100 = {PPM_MINUS_100};
        bins ppm_0 = {PPM_ZERO};
        bins ppm_plus_100 = {PPM_PLUS_100};
      }
      bandwidth_x_offset: cross bandwidth, offset;
    endgroup

    // -------------------------------------------------------------------------
    // APB, once per completed access
    // -------------------------------------------------------------------------
    // Bin entry[i] is register i of the register map in offset order
    covergroup cg_apb_register;
      register_entry: coverpoint entry {bins entry[] = {[0 : REG_COUNT - 1]};}
      direction: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
      register_x_direction: cross register_entry, direction;
    endgroup

    covergroup cg_apb_table_waits;
      waits: coverpoint waits {
        bins waits_0 = {0};
        bins waits_1_14 = {[1 : 14]};
        bins waits_15 = {15};
        bins waits_16_17 = {[16 : 17]};
        bins waits_18_up = {[18 : $]};
      }
    endgroup

    covergroup cg_apb_error;
      cause: coverpoint cause {
        bins unmapped = {APB_CAUSE_UNMAPPED};
        bins table_length = {APB_CAUSE_TABLE_LENGTH};
        bins illegal_value = {APB_CAUSE_ILLEGAL_VALUE};
        bins read_only_table = {APB_CAUSE_READ_ONLY_TABLE};
        bins bank_timeout = {APB_CAUSE_BANK_TIMEOUT};
      }
    endgroup

    // -------------------------------------------------------------------------
    // Lock state machine, as LOCK_STATE polls see it
    // -------------------------------------------------------------------------
    covergroup cg_lock_state;
      state: coverpoint state {
        bins idle = {LOCK_STATE_IDLE};
        bins agc = {LOCK_STATE_AGC};
        bins cp_search = {LOCK_STATE_CP_SEARCH};
        bins int_search = {LOCK_STATE_INT_SEARCH};
        bins loop = {LOCK_STATE_LOOP};
        bins fill = {LOCK_STATE_FILL};
        bins sync = {LOCK_STATE_SYNC};
        bins locked = {LOCK_STATE_LOCKED};
      }
    endgroup

    covergroup cg_lock_event;
      lock_event: coverpoint lock_event {
        bins restart_agc = {LOCK_EVENT_RESTART_AGC};
        bins restart_cp = {LOCK_EVENT_RESTART_CP};
        bins restart_int = {LOCK_EVENT_RESTART_INT};
        bins restart_loop = {LOCK_EVENT_RESTART_LOOP};
        bins restart_fill = {LOCK_EVENT_RESTART_FILL};
        bins restart_sync = {LOCK_EVENT_RESTART_SYNC};
        bins relock = {LOCK_EVENT_RELOCK};
        bins sync_loss = {LOCK_EVENT_SYNC_LOSS};
        bins retune = {LOCK_EVENT_RETUNE};
      }
    endgroup

    // -------------------------------------------------------------------------
    // Datapath events
    // -------------------------------------------------------------------------
    // FFT_OVERRUN and SDM_ERASED at the end of each test. The seq_break that
    // follows a dropped symbol is a cover property of cdm_tb_cover.
    covergroup cg_fft_overrun;
      overrun: coverpoint overrun {bins none = {1'b0}; bins dropped_symbol = {1'b1};}
    endgroup

    covergroup cg_erased_symbol;
      erased: coverpoint erased {bins none = {1'b0}; bins erased_symbol = {1'b1};}
    endgroup

    // Bytes the RS decoder must correct in each codeword, from the decoded
    // bits against the transmitter
    covergroup cg_rs_decoding;
      corrected: coverpoint corrected {
        bins bytes[] = {[0 : 8]};
        bins uncorrectable = {[9 : $]};
      }
    endgroup

    // Group phase of the first whole codeword after each restart of the
    // decoded bits, where the outer sync search begins
    covergroup cg_outer_sync;
      group_phase: coverpoint group_phase {bins phase[] = {[0 : 7]};}
    endgroup

    covergroup cg_packet_fifo;
      fifo_event: coverpoint fifo_event {
        bins empty = {FIFO_EVENT_EMPTY};
        bins full = {FIFO_EVENT_FULL};
        bins drop = {FIFO_EVENT_DROP};
        bins flush_in_packet = {FIFO_EVENT_FLUSH_IN_PACKET};
      }
    endgroup

    // Per-carrier MER, once per carrier read from its window
    covergroup cg_carrier_mer;
      carrier_kind: coverpoint carrier_kind {
        bins data = {CARRIER_DATA};
        bins scattered_pilot = {CARRIER_SCATTERED_PILOT};
        bins continual_pilot = {CARRIER_CONTINUAL_PILOT};
      }
    endgroup

    function new();
      cg_mode_guard = new();
      cg_constellation_rate = new();
      cg_bandwidth_offset = new();
      cg_apb_register = new();
      cg_apb_table_waits = new();
      cg_apb_error = new();
      cg_lock_state = new();
      cg_lock_event = new();
      cg_fft_overrun = new();
      cg_erased_symbol = new();
      cg_rs_decoding = new();
      cg_outer_sync = new();
      cg_packet_fifo = new();
      cg_carrier_mer = new();
    endfunction

    // -------------------------------------------------------------------------
    // Sampling
    // -------------------------------------------------------------------------
    function void packet(mode_e mode, guard_e guard, const_e constellation, rate_e rate,
                         bandwidth_e bandwidth, real ppm);
      this.mode = mode;
      this.guard = guard;
      this.constellation = constellation;
      this.rate = rate;
      this.bandwidth = bandwidth;
      offset_class = ppm_class(ppm);
      cg_mode_guard.sample();
      cg_constellation_rate.sample();
      cg_bandwidth_offset.sample();
    endfunction

    // A register answers PSLVERR only for an illegal value, a table only past
    // its length or for a write to a read-only table
    function void apb_access(int unsigned address, bit write, int unsigned waits, bit error);
      bit in_table = 1'b0;
      bit beyond = 1'b0;
      bit read_only = 1'b0;
      this.write = write;
      entry = register_index(address);
      if (entry >= 0 && !error) cg_apb_register.sample();
      for (int t = 0; t < TABLE_COUNT; t++) begin
        int unsigned base = table_base(t);
        if (address >= base && address < base + table_window(t)) begin
          in_table = 1'b1;
          beyond = (address - base) / 4 >= table_words(t);
          read_only = (base == TABLE_CARRIER_MER_BASE || base == TABLE_CAPTURE_BASE);
        end
      end
      if (in_table && !error) begin
        this.waits = waits;
        cg_apb_table_waits.sample();
      end
      if (error) begin
        if (waits >= 64) cause = APB_CAUSE_BANK_TIMEOUT;
        else if (entry >= 0 && write) cause = APB_CAUSE_ILLEGAL_VALUE;
        else if (in_table && beyond) cause = APB_CAUSE_TABLE_LENGTH;
        else if (in_table && read_only && write) cause = APB_CAUSE_READ_ONLY_TABLE;
        else cause = APB_CAUSE_UNMAPPED;
        cg_apb_error.sample();
      end
    endfunction

    function void lock_state(int unsigned state);
      this.state = state;
      cg_lock_state.sample();
    endfunction

    function void lock_change(lock_event_e lock_event);
      this.lock_event = lock_event;
      cg_lock_event.sample();
    endfunction

    function void end_of_test(bit overrun, bit erased);
      this.overrun = overrun;
      this.erased = erased;
      cg_fft_overrun.sample();
      cg_erased_symbol.sample();
    endfunction

    function void codeword(int unsigned corrected);
      this.corrected = corrected;
      cg_rs_decoding.sample();
    endfunction

    function void sync_phase(int unsigned group_phase);
      this.group_phase = group_phase;
      cg_outer_sync.sample();
    endfunction

    function void fifo(fifo_event_e fifo_event);
      this.fifo_event = fifo_event;
      cg_packet_fifo.sample();
    endfunction

    function void carrier_mer(carrier_kind_e carrier_kind);
      this.carrier_kind = carrier_kind;
      cg_carrier_mer.sample();
    endfunction
  endclass

  // ===========================================================================
  // Table windows
  // ===========================================================================
  // A table's window runs to the next table's base, the last one to the end
  // of the address space
  function automatic int unsigned table_base(int t);
    int unsigned bases[TABLE_COUNT] = '{
        TABLE_CP_2K_BASE,
        TABLE_CP_8K_BASE,
        TABLE_TPS_2K_BASE,
        TABLE_TPS_8K_BASE,
        TABLE_PERM_QPSK_BASE,
        TABLE_PERM_16QAM_BASE,
        TABLE_PERM_64QAM_BASE,
        TABLE_HQ_2K_BASE,
        TABLE_HQ_8K_BASE,
        TABLE_INTERP_BASE,
        TABLE_CARRIER_MER_BASE,
        TABLE_CAPTURE_BASE
    };
    return bases[t];
  endfunction

  function automatic int unsigned table_words(int t);
    int unsigned words[TABLE_COUNT] = '{
        TABLE_CP_2K_WORDS,
        TABLE_CP_8K_WORDS,
        TABLE_TPS_2K_WORDS,
        TABLE_TPS_8K_WORDS,
        TABLE_PERM_QPSK_WORDS,
        TABLE_PERM_16QAM_WORDS,
        TABLE_PERM_64QAM_WORDS,
        TABLE_HQ_2K_WORDS,
        TABLE_HQ_8K_WORDS,
        TABLE_INTERP_WORDS,
        TABLE_CARRIER_MER_WORDS,
        TABLE_CAPTURE_WORDS
    };
    return words[t];
  endfunction

  function automatic int unsigned table_window(int t);
    return (t == TABLE_COUNT - 1) ? (1 << 18) - table_base(t) : table_base(t + 1) - table_base(t);
  endfunction

  cdm_cover cover_h;

  function automatic cdm_cover coverage();
    if (cover_h == null) cover_h = new();
    return cover_h;
  endfunction

endpackage
