// =============================================================================
// cdm_fw_pkg.sv : APB driver and firmware model
// =============================================================================

package cdm_fw_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_tx_pkg::*;

  // A bank that has not answered after 64 cycles is faulty, so the slave
  // must end every access well before this.
  localparam int unsigned APB_WAIT_LIMIT = 80;

  typedef class cdm_tps_reader;

  typedef enum {
    APB_OKAY,
    APB_ERROR,
    APB_ANY
  } apb_expect_e;

  function automatic logic [31:0] rw_mask(int unsigned offset);
    foreach (REG_OFFSET[i]) if (REG_OFFSET[i] == offset) return REG_RW_MASK[i];
    return '0;
  endfunction

  function automatic logic [31:0] reset_value(int unsigned offset);
    foreach (REG_OFFSET[i]) if (REG_OFFSET[i] == offset) return REG_RESET[i];
    return '0;
  endfunction

  // ===========================================================================
  // APB4 master
  // ===========================================================================
  class cdm_apb_driver;
    virtual cdm_apb_if vif;
    int unsigned       errors;
    int unsigned       transfers;
    int unsigned       max_waits;
    int unsigned       idle_max   = 2;
    cdm_rng            rng;
    std::semaphore     bus;

    // Register words as the completed writes left them, by byte lane
    logic [31:0]       written   [int unsigned];

    function new(virtual cdm_apb_if vif, longint unsigned seed);
      this.vif = vif;
      rng = new(seed);
      bus = new(1);
      errors = 0;
      transfers = 0;
      max_waits = 0;
    endfunction

    // i_rst_n returns every register to its reset value
    function void forget_writes();
      written.delete();
    endfunction

    function logic [31:0] programmed(int unsigned address, logic [31:0] reset_word);
      return written.exists(address) ? written[address] : reset_word;
    endfunction

    local function void keep_write(int unsigned address, logic [31:0] data, logic [3:0] strobe,
                                   logic [31:0] reset_word);
      logic [31:0] word = programmed(address, reset_word);
      for (int b = 0; b < 4; b++) if (strobe[b]) word[b*8+:8] = data[b*8+:8];
      written[address] = word;
    endfunction

    // Bus idle, driven before reset is released
    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Drives on the falling edge and samples on the rising edge. With
    // at_edge set the caller is already at a falling edge and the setup cycle
    // starts there, which places an access in an exact cycle.
    task automatic transfer(input bit write, input int unsigned address, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                            input bit at_edge = 1'b0);
      int unsigned waits = 0;
      int unsigned gap;

      // Background firmware threads share the bus, so a transfer holds it
      bus.get(1);
      if (!at_edge) begin
        gap = rng.below(idle_max + 1);
        repeat (gap + 1) @(negedge vif.clk);
      end
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = 18'(address);
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 3'(rng.below(8));
      @(negedge vif.clk);
      vif.penable = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > APB_WAIT_LIMIT) begin
          $error("APB %s at 0x%05h: no PREADY after %0d cycles", write ? "write" : "read", address,
                 waits);
          errors++;
          break;
        end
      end
      rdata = vif.prdata;
      error = (vif.pslverr === 1'b1);
      if (waits > max_waits) max_waits = waits;
      transfers++;
      @(negedge vif.clk);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      bus.put(1);
    endtask

    local function void check_response(string kind, int unsigned address, bit error,
                                       apb_expect_e expect_response);
      if (expect_response == APB_OKAY && error) begin
        $error("APB %s at 0x%05h: unexpected PSLVERR", kind, address);
        errors++;
      end
      if (expect_response == APB_ERROR && !error) begin
        $error("APB %s at 0x%05h: PSLVERR expected", kind, address);
        errors++;
      end
    endfunction

    task automatic write(input int unsigned address, input logic [31:0] data,
                         input logic [3:0] strobe = 4'hF,
                         input apb_expect_e expect_response = APB_OKAY, input bit at_edge = 1'b0);
      logic [31:0] unused;
      bit          error;
      transfer(1'b1, address, data, strobe, unused, error, at_edge);
      check_response("write", address, error, expect_response);
      if (!error) keep_write(address, data, strobe, reset_value(address));
    endtask

    task automatic read(input int unsigned address, output logic [31:0] data,
                        input apb_expect_e expect_response = APB_OKAY, input bit at_edge = 1'b0);
      bit error;
      transfer(1'b0, address, 32'h0, 4'h0, data, error, at_edge);
      check_response("read", address, error, expect_response);
      if (error && data !== 32'h0) begin
        $error("APB read at 0x%05h: PRDATA 0x%08h on PSLVERR, expected 0", address, data);
        errors++;
      end
    endtask

    task automatic read_expect(input int unsigned address, input logic [31:0] expected,
                               input logic [31:0] mask = 32'hFFFF_FFFF, input bit at_edge = 1'b0);
      logic [31:0] data;
      read(address, data, APB_OKAY, at_edge);
      if ((data & mask) !== (expected & mask)) begin
        $error("APB read at 0x%05h: 0x%08h, expected 0x%08h under mask 0x%08h", address, data,
               expected, mask);
        errors++;
      end
    endtask

    task automatic read_expect_at_edge(input int unsigned address, input logic [31:0] expected);
      read_expect(address, expected, 32'hFFFF_FFFF, 1'b1);
    endtask
  endclass

  // ===========================================================================
  // Firmware
  // ===========================================================================
  class cdm_firmware;
    cdm_apb_driver apb;
    cdm_tx_config  config_h;
    int unsigned   errors;
    bit            verify_tables = 1'b1;

    // With tps_driven set the firmware does not know the constellation and
    // rate. It starts with QPSK 1/2, loads every bit permutation, and takes
    // both from the TPS bits later.
    bit            tps_driven = 1'b0;

    // With auto_mode set, TX_CFG.auto_mode is 1 and the mode and guard fields
    // hold wrong values, so only detection can find them
    bit            auto_mode = 1'b0;

    // Writes that a test adds to the register set-up, made in order after it
    int unsigned   extra_address[$];
    logic [31:0]   extra_value[$];

    function new(cdm_apb_driver apb, cdm_tx_config config_h);
      this.apb = apb;
      this.config_h = config_h;
      errors = 0;
    endfunction

    function logic [31:0] tx_cfg_value();
      logic [31:0] value = '0;
      value[TX_CFG_MODE_SHIFT+:1] = auto_mode ? ~config_h.mode : config_h.mode;
      value[TX_CFG_GUARD_SHIFT+:2] = auto_mode ? 2'(config_h.guard + 1) : config_h.guard;
      value[TX_CFG_AUTO_MODE_SHIFT] = auto_mode;
      value[TX_CFG_BANDWIDTH_SHIFT+:2] = config_h.bandwidth;
      value[TX_CFG_CONSTELLATION_SHIFT+:2] = tps_driven ? 2'd0 : config_h.constellation;
      value[TX_CFG_RATE_SHIFT+:3] = tps_driven ? 3'd0 : config_h.rate;
      return value;
    endfunction

    // Constellation and rate from the last frame the TPS reader accepted
    task automatic program_from_tps(cdm_tps_reader reader);
      logic [31:0] value;
      apb.read(TX_CFG, value);
      value[TX_CFG_CONSTELLATION_SHIFT+:2] = 2'(reader.last_fields["constellation"]);
      value[TX_CFG_RATE_SHIFT+:3] = 3'(reader.last_fields["rate"]);
      apb.write(TX_CFG, value);
    endtask

    // -------------------------------------------------------------------------
    // Tables
    // -------------------------------------------------------------------------
    task automatic load_table(string name, int unsigned base, int unsigned words,
                              ref int values[$]);
      if (values.size() > words) begin
        $error("%s: %0d entries do not fit %0d words", name, values.size(), words);
        errors++;
        return;
      end
      foreach (values[i]) apb.write(base + 4 * i, values[i]);
      if (verify_tables) begin
        foreach (values[i]) apb.read_expect(base + 4 * i, values[i]);
      end
    endtask

    task automatic load_tables();
      int list[$];
      cdm_tables tables = config_h.tables;
      load_table("cp_2k", TABLE_CP_2K_BASE, TABLE_CP_2K_WORDS, tables.cp_2k);
      load_table("cp_8k", TABLE_CP_8K_BASE, TABLE_CP_8K_WORDS, tables.cp_8k);
      load_table("tps_2k", TABLE_TPS_2K_BASE, TABLE_TPS_2K_WORDS, tables.tps_2k);
      load_table("tps_8k", TABLE_TPS_8K_BASE, TABLE_TPS_8K_WORDS, tables.tps_8k);
      if (tps_driven) begin
        load_table("perm_qpsk", TABLE_PERM_QPSK_BASE, TABLE_PERM_QPSK_WORDS, tables.perm_qpsk);
        load_table("perm_16qam", TABLE_PERM_16QAM_BASE, TABLE_PERM_16QAM_WORDS, tables.perm_16qam);
        load_table("perm_64qam", TABLE_PERM_64QAM_BASE, TABLE_PERM_64QAM_WORDS, tables.perm_64qam);
      end else begin
        tables.perm(config_h.constellation, list);
        case (config_h.constellation)
          CONST_QPSK:  load_table("perm_qpsk", TABLE_PERM_QPSK_BASE, TABLE_PERM_QPSK_WORDS, list);
          CONST_16QAM:
          load_table("perm_16qam", TABLE_PERM_16QAM_BASE, TABLE_PERM_16QAM_WORDS, list);
          default:     load_table("perm_64qam", TABLE_PERM_64QAM_BASE, TABLE_PERM_64QAM_WORDS, list);
        endcase
      end
      if (config_h.mode == MODE_2K || auto_mode) begin
        load_table("hq_2k", TABLE_HQ_2K_BASE, TABLE_HQ_2K_WORDS, tables.hq_2k);
      end
      if (config_h.mode == MODE_8K || auto_mode) begin
        load_table("hq_8k", TABLE_HQ_8K_BASE, TABLE_HQ_8K_WORDS, tables.hq_8k);
      end
      load_table("interp_sets", TABLE_INTERP_BASE, TABLE_INTERP_WORDS, tables.interp);
      load_estimate_noise();
    endtask

    // Estimate noise correction of the four sets, 2K words first, then 8K
    task automatic load_estimate_noise();
      int words[$];
      int first;
      config_h.tables.read_hex("interp_noise", words);
      if (words.size() != 8) begin
        $error("interp_noise: %0d words, expected 8", words.size());
        errors++;
        return;
      end
      first = (config_h.mode == MODE_8K) ? 4 : 0;
      apb.write(EST_NOISE0, words[first]);
      apb.write(EST_NOISE1, words[first+1]);
      apb.write(EST_NOISE2, words[first+2]);
      apb.write(EST_NOISE3, words[first+3]);
    endtask

    // Position lists live in flops and return to 0 on i_rst_n
    task automatic load_position_lists();
      cdm_tables tables = config_h.tables;
      load_table("cp_2k", TABLE_CP_2K_BASE, TABLE_CP_2K_WORDS, tables.cp_2k);
      load_table("cp_8k", TABLE_CP_8K_BASE, TABLE_CP_8K_WORDS, tables.cp_8k);
      load_table("tps_2k", TABLE_TPS_2K_BASE, TABLE_TPS_2K_WORDS, tables.tps_2k);
      load_table("tps_8k", TABLE_TPS_8K_BASE, TABLE_TPS_8K_WORDS, tables.tps_8k);
    endtask

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------
    task automatic check_identity();
      apb.read_expect(ID, ID_RESET);
    endtask

    // TX_CFG goes in by byte lanes, and an illegal constellation must bounce
    task automatic program_registers();
      logic [31:0] tx_cfg = tx_cfg_value();
      logic [31:0] illegal;

      apb.write(TX_CFG, tx_cfg, 4'b0001);
      apb.write(TX_CFG, tx_cfg, 4'b0010);
      apb.write(TX_CFG, tx_cfg, 4'b0100);
      apb.write(TX_CFG, tx_cfg, 4'b1000);
      apb.read_expect(TX_CFG, tx_cfg, rw_mask(TX_CFG));
      illegal = tx_cfg;
      illegal[TX_CFG_CONSTELLATION_SHIFT+:2] = 2'd3;
      apb.write(TX_CFG, illegal, 4'hF, APB_ERROR);
      apb.read_expect(TX_CFG, tx_cfg, rw_mask(TX_CFG));

      apb.write(CHEST_CFG, (CHEST_CFG_RESET & ~CHEST_CFG_PILOT_SEED_MASK) |
                           (32'(config_h.pilot_seed) << CHEST_CFG_PILOT_SEED_SHIFT));
      apb.write(ED_SEED, 32'(config_h.dispersal_seed) << ED_SEED_ED_SEED_SHIFT);
      apb.write(TPS_SYNC, 32'(config_h.tps_sync) << TPS_SYNC_TPS_SYNC_WORD_SHIFT);
      apb.write(ED_SEED, 32'h0, 4'hF, APB_ERROR);
      apb.read_expect(CHEST_CFG, 32'(config_h.pilot_seed), CHEST_CFG_PILOT_SEED_MASK);
      apb.read_expect(ED_SEED, 32'(config_h.dispersal_seed), ED_SEED_ED_SEED_MASK);
      apb.read_expect(TPS_SYNC, 32'(config_h.tps_sync), TPS_SYNC_TPS_SYNC_WORD_MASK);

      // Unassigned offsets, the read-only windows and a word past a table
      apb.write('h28, 32'hFFFF_FFFF, 4'hF, APB_ERROR);
      apb.write('h2C, 32'hFFFF_FFFF, 4'hF, APB_ERROR);
      apb.read_expect(TX_CFG, tx_cfg, rw_mask(TX_CFG));
      apb.write(TABLE_CARRIER_MER_BASE, 32'h0, 4'hF, APB_ERROR);
      apb.write(TABLE_CAPTURE_BASE, 32'hFFFF_FFFF, 4'hF, APB_ERROR);
      begin
        logic [31:0] data;
        apb.read(TABLE_CAPTURE_BASE + 4 * TABLE_CAPTURE_WORDS, data, APB_ERROR);
      end

      apb.write(
          IRQ_ENABLE,
          IRQ_ENABLE_LOCK_GAINED_MASK | IRQ_ENABLE_LOCK_LOST_MASK | IRQ_ENABLE_FIFO_DROP_MASK);
      foreach (extra_address[i]) apb.write(extra_address[i], extra_value[i]);
    endtask

    function void add_write(int unsigned address, logic [31:0] value);
      extra_address.push_back(address);
      extra_value.push_back(value);
    endfunction

    task automatic enable_acquisition();
      apb.write(CTRL, CTRL_ACQ_ENABLE_MASK);
    endtask

    // Whole start-up after i_rst_n
    task automatic start();
      check_identity();
      load_tables();
      program_registers();
      enable_acquisition();
    endtask

    task automatic lock_state(output logic [2:0] state, output bit lock);
      logic [31:0] data;
      apb.read(LOCK_STATE, data);
      state = data[LOCK_STATE_STATE_SHIFT+:3];
      lock  = data[LOCK_STATE_LOCK_SHIFT];
    endtask

    task automatic read_register(input int unsigned address, output logic [31:0] data);
      apb.read(address, data);
    endtask

    // -------------------------------------------------------------------------
    // Doppler class
    // -------------------------------------------------------------------------
    // A class is entered on a reading in [enter_low, enter_high) and kept
    // while readings stay in [keep_low, keep_high). The gap between the two
    // ranges stops a channel near a bound from changing class at every reading.
    typedef struct packed {
      logic [16:0] enter_low;
      logic [16:0] enter_high;
      logic [16:0] keep_low;
      logic [16:0] keep_high;
      logic [31:0] car_gain;
      logic [31:0] car_det;
      logic [31:0] car_lock;
    } doppler_class_t;

    localparam int unsigned DOPPLER_CLASS_COUNT = 3;
    localparam int unsigned DOPPLER_FIXED = 0;
    localparam int unsigned DOPPLER_MODERATE = 1;
    localparam int unsigned DOPPLER_HIGH = 2;
    localparam logic [16:0] SPREAD_END = 17'h1_0000;

    localparam doppler_class_t DOPPLER_CLASS[DOPPLER_CLASS_COUNT] = '{
        '{17'd0,    17'd576,    17'd0,    17'd576,    32'hA604_5202, 32'h0000_0004, 32'h0018_0400},
        '{17'd576,  17'd2048,   17'd432,  17'd2048,   32'hF806_5202, 32'h0000_0306, 32'h0018_0600},
        '{17'd2048, SPREAD_END, 17'd1536, SPREAD_END, 32'hF806_5202, 32'h0000_0307, 32'h0018_0800}
    };

    static function string doppler_class_name(int unsigned index);
      case (index)
        DOPPLER_FIXED:    return "fixed";
        DOPPLER_MODERATE: return "moderate";
        default:          return "high";
      endcase
    endfunction

    // The class whose enter range holds the reading
    static function int unsigned doppler_class_of(int unsigned spread);
      foreach (DOPPLER_CLASS[index]) begin
        if (spread >= DOPPLER_CLASS[index].enter_low && spread < DOPPLER_CLASS[index].enter_high)
          return index;
      end
      return DOPPLER_HIGH;
    endfunction

    // The class after a reading, kept while the reading stays in its keep range
    static function int unsigned doppler_class_after(int unsigned present, int unsigned spread);
      if (spread >= DOPPLER_CLASS[present].keep_low && spread < DOPPLER_CLASS[present].keep_high)
        return present;
      return doppler_class_of(spread);
    endfunction

    // The reset state of the registers is the fixed class. A firmware that
    // follows the readout starts in the moderate class (add_doppler_class).
    int unsigned doppler_class         = DOPPLER_FIXED;
    int unsigned doppler_spread        = 0;
    bit          doppler_valid         = 1'b0;
    int unsigned doppler_polls         = 0;
    int unsigned doppler_class_changes = 0;
    bit          doppler_stop          = 1'b0;

    // CAR_GAIN, CAR_DET and CAR_LOCK of a class, in the order they are written
    static function void doppler_class_writes(int unsigned index, output int unsigned address[3],
                                              output logic [31:0] value[3]);
      address  = '{CAR_GAIN, CAR_DET, CAR_LOCK};
      value[0] = DOPPLER_CLASS[index].car_gain;
      value[1] = DOPPLER_CLASS[index].car_det;
      value[2] = DOPPLER_CLASS[index].car_lock;
    endfunction

    // One class for the whole run, written with the register set-up
    function void add_doppler_class(int unsigned index);
      int unsigned address[3];
      logic [31:0] value  [3];
      doppler_class_writes(index, address, value);
      foreach (address[i]) add_write(address[i], value[i]);
      doppler_class = index;
    endfunction

    task automatic program_doppler_class(int unsigned index);
      int unsigned address[3];
      logic [31:0] value  [3];
      doppler_class_writes(index, address, value);
      foreach (address[i]) apb.write(address[i], value[i]);
      doppler_class = index;
    endtask

    task automatic read_doppler(output bit valid, output int unsigned spread);
      logic [31:0] value;
      apb.read(DOPPLER, value);
      valid  = value[DOPPLER_VALID_SHIFT];
      spread = value[DOPPLER_SPREAD_SHIFT+:16];
    endtask

    // Reads DOPPLER every few symbols. A valid reading with a new value is
    // held against the present class, and a reading outside its keep range
    // programs the class whose enter range holds it.
    task automatic follow_doppler(int unsigned symbol_clocks, int unsigned poll_symbols = 4);
      bit          valid;
      int unsigned spread;
      int unsigned index;
      while (!doppler_stop) begin
        repeat (poll_symbols * symbol_clocks) @(posedge apb.vif.clk);
        if (doppler_stop) break;
        doppler_polls++;
        read_doppler(valid, spread);
        if (!valid || (doppler_valid && spread == doppler_spread)) continue;
        doppler_valid  = 1'b1;
        doppler_spread = spread;
        index = doppler_class_after(doppler_class, spread);
        if (index == doppler_class) continue;
        $display("firmware: DOPPLER.spread %0d, %s class from symbol %0d after enable", spread,
                 doppler_class_name(index), doppler_polls * poll_symbols);
        program_doppler_class(index);
        doppler_class_changes++;
      end
    endtask
  endclass

  // ===========================================================================
  // TPS reader
  // ===========================================================================
  // Firmware side of the TPS unit. Each latched frame is read over APB, its
  // parity checked in the team's layout, and its 67 bits compared with the
  // frame that the transmitter sent with the same frame number.
  class cdm_tps_reader;
    cdm_apb_driver   apb;
    cdm_ofdm_tx      tx;
    cdm_tps_layout   layout;
    int unsigned     symbol_clocks;
    int unsigned     errors;

    int unsigned     frames_read;
    int unsigned     frames_seen;
    int unsigned     wrong_bits;
    int unsigned     parity_failures;
    int unsigned     superframe_crossings;
    int unsigned     inverted_frames;
    int              last_frame;
    int unsigned     last_count;
    real             est_valid_symbol;
    real             frame_sync_symbol;
    longint          cycle;
    tps_frame_t      last_bits;
    bit              last_parity_ok = 1'b0;
    int unsigned     last_fields[string];

    function new(cdm_apb_driver apb, cdm_ofdm_tx tx, int unsigned symbol_clocks);
      this.apb = apb;
      this.tx = tx;
      this.symbol_clocks = symbol_clocks;
      layout = tx.config_h.tables.tps_layout;
      errors = 0;
      frames_read = 0;
      frames_seen = 0;
      wrong_bits = 0;
      parity_failures = 0;
      superframe_crossings = 0;
      inverted_frames = 0;
      last_frame = -1;
      last_count = 0;
      est_valid_symbol = -1.0;
      frame_sync_symbol = -1.0;
      cycle = 0;
    endfunction

    local function void fail(string message);
      $error("tps: %s", message);
      errors++;
    endfunction

    function real symbols_now();
      return real'(cycle) / symbol_clocks;
    endfunction

    function logic [31:0] config_value(int unsigned confirm = 2, int unsigned miss = 2);
      logic [31:0] value = '0;
      value[TPS_CFG_FRAME_NUM_POS_SHIFT+:7] = 7'(layout.first["frame_number"]);
      value[TPS_CFG_FRAME_MISS_SHIFT+:4] = 4'(miss);
      value[TPS_CFG_FRAME_CONFIRM_SHIFT+:4] = 4'(confirm);
      return value;
    endfunction

    task automatic setup(int unsigned confirm = 2, int unsigned miss = 2);
      apb.write(TPS_CFG, config_value(confirm, miss));
      apb.read_expect(TPS_CFG, config_value(confirm, miss), rw_mask(TPS_CFG));
    endtask

    // Three words and the count around them, read again if a frame latched
    // between the first and the last read
    task automatic read_frame(output tps_frame_t bits, output logic [31:0] status,
                              output logic [31:0] count);
      logic [31:0] words[3];
      logic [31:0] after;
      for (int attempt = 0; attempt < 3; attempt++) begin
        apb.read(TPS_FRAMES, count);
        apb.read(TPS_STATUS, status);
        apb.read(TPS_BITS0, words[0]);
        apb.read(TPS_BITS1, words[1]);
        apb.read(TPS_BITS2, words[2]);
        apb.read(TPS_FRAMES, after);
        if (after == count) break;
      end
      bits[0] = 1'b0;
      for (int i = 1; i < TPS_FRAME_BITS; i++) bits[i] = words[(i-1)/32][(i-1)%32];
      if (words[2][31:3] != 0) fail($sformatf("TPS_BITS2 reserved bits 0x%08h", words[2]));
    endtask

    // The newest whole frame sent with this frame number
    local function int sent_frame(int unsigned number);
      int whole = int'(tx.symbol_count / SYMBOLS_PER_FRAME);
      for (int frame = whole - 1; frame >= 0 && frame >= whole - 4; frame--) begin
        if ((frame + int'(tx.config_h.tps_first_frame)) % 4 == int'(number)) return frame;
      end
      return -1;
    endfunction

    local task automatic check_frame(tps_frame_t bits, logic [31:0] status, logic [31:0] count);
      int unsigned number = status[TPS_STATUS_FRAME_NUMBER_SHIFT+:2];
      int          frame = sent_frame(number);
      int unsigned differ = 0;
      logic [31:0] irq;
      frames_read++;

      if (layout.syndrome(bits) != 0) begin
        parity_failures++;
        fail($sformatf("frame %0d fails the parity check, syndrome 0x%04h", count,
                       layout.syndrome(bits)));
      end
      if (layout.get(bits, "frame_number") != number) begin
        fail($sformatf("TPS_STATUS.frame_number %0d, the bits carry %0d", number,
                       layout.get(bits, "frame_number")));
      end
      if (!status[TPS_STATUS_FRAME_SYNC_SHIFT]) fail("a frame latched without frame sync");
      if (frame < 0) begin
        fail($sformatf("frame number %0d matches no whole frame sent", number));
        return;
      end
      for (int i = 1; i < TPS_FRAME_BITS; i++) differ += (bits[i] != tx.tps_sent[frame][i]);
      wrong_bits += differ;
      if (differ != 0) begin
        fail($sformatf("frame %0d (number %0d): %0d of 67 bits differ from those sent", frame,
                       number, differ));
      end
      if (last_frame >= 0 && frame != last_frame + 1 && count == last_count + 1) begin
        fail($sformatf("frame %0d latched after frame %0d", frame, last_frame));
      end
      if (last_frame >= 0 && frame == last_frame + 1 && number == 0) superframe_crossings++;
      if (layout.get(bits, "sync") != tx.config_h.tps_sync[15:0]) inverted_frames++;
      if (last_frame >= 0 && frame == last_frame + 1 && !status[TPS_STATUS_SUPERFRAME_SYNC_SHIFT])
        fail("superframe_sync clear with consecutive frame numbers");
      if (status[TPS_STATUS_PHASE_MISMATCH_SHIFT]) fail("phase_mismatch set on a clean channel");

      // The tps_frame event is raised whether or not it is enabled
      apb.read(IRQ_RAW, irq);
      if (!irq[IRQ_RAW_TPS_FRAME_SHIFT]) fail("IRQ_RAW.tps_frame clear after a frame latched");
      apb.write(IRQ_STATUS, IRQ_STATUS_TPS_FRAME_MASK);

      foreach (layout.first[name]) last_fields[name] = layout.get(bits, name);
      last_parity_ok = (layout.syndrome(bits) == 0);
      last_bits = bits;
      last_frame = frame;
      $display("tps: frame %0d latched at symbol %.1f, number %0d, %0d bits differ", frame,
               symbols_now(), number, differ);
    endtask

    local task automatic count_cycles();
      forever begin
        @(posedge apb.vif.clk);
        cycle++;
      end
    endtask

    // Polls twice a symbol until stopped
    bit stop = 1'b0;

    task automatic run();
      tps_frame_t  bits;
      logic [31:0] status;
      logic [31:0] count;
      logic [31:0] value;
      fork
        count_cycles();
      join_none
      while (!stop) begin
        repeat (symbol_clocks / 2) @(posedge apb.vif.clk);
        if (est_valid_symbol < 0.0) begin
          apb.read(CHEST_STATUS, value);
          if (value[CHEST_STATUS_EST_VALID_SHIFT]) est_valid_symbol = symbols_now();
        end
        if (frame_sync_symbol < 0.0) begin
          apb.read(TPS_STATUS, value);
          if (value[TPS_STATUS_FRAME_SYNC_SHIFT]) begin
            frame_sync_symbol = symbols_now();
            $display("tps: frame_sync at symbol %.1f, TPS_STATUS 0x%08h", frame_sync_symbol, value);
          end
        end
        apb.read(TPS_FRAMES, count);
        if (count == last_count) continue;
        if (count != last_count + 1 && last_count != 0) begin
          fail($sformatf("TPS_FRAMES went from %0d to %0d between two reads", last_count, count));
        end
        read_frame(bits, status, count);
        check_frame(bits, status, count);
        last_count = count;
        frames_seen = count;
      end
    endtask

    function string summary();
      string sync_text = $sformatf("frame sync at %.1f, estimate valid at %.1f, %0d frames counted",
                                   frame_sync_symbol, est_valid_symbol, frames_seen);
      return {
        sync_text,
        $sformatf(
            ", %0d frames read, %0d wrong bits, %0d parity failures, %0d superframe crossings, %0d inverted",
            frames_read, wrong_bits, parity_failures, superframe_crossings, inverted_frames)
      };
    endfunction
  endclass

endpackage
