// =============================================================================
// cdm_env_pkg.sv : top-level test environment
// =============================================================================

package cdm_env_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_cover_pkg::*;
  import cdm_tx_pkg::*;
  import cdm_chan_pkg::*;
  import cdm_fw_pkg::*;
  import cdm_ts_pkg::*;
  import cdm_mon_pkg::*;
  import cdm_lock_pkg::*;

  localparam string TABLES_DIR = "dv/tests/cases";

  // Symbols held after every rise of o_lock beyond the invariant's period count
  localparam int unsigned HOLD_EXTRA_SYMBOLS = 4;

  typedef class cdm_top_test;

  // Invariant period count N = n(m) + 2^a + 1 of one loop's detector register
  function automatic int unsigned invariant_periods(logic [31:0] detector);
    int unsigned window = detector[CAR_DET_WINDOW_LOG2_SHIFT+:4];
    int unsigned leak = detector[CAR_DET_ACC_LOG2_SHIFT+:4];
    real         updates = $ln(3.0) / -$ln(1.0 - 1.0 / real'(1 << window));
    return int'($ceil(updates)) + (1 << leak) + 1;
  endfunction

  function automatic string state_name(logic [2:0] state);
    case (state)
      3'd0:    return "IDLE";
      3'd1:    return "AGC";
      3'd2:    return "CP_SEARCH";
      3'd3:    return "INT_SEARCH";
      3'd4:    return "LOOP";
      3'd5:    return "FILL";
      3'd6:    return "SYNC";
      default: return "LOCKED";
    endcase
  endfunction

  // ===========================================================================
  // ADC driver
  // ===========================================================================
  // One sample every ADC_PERIOD clocks, driven on the falling edge. The tuner
  // applies the present o_agc_gain to the IF before the ADC. A level step
  // adds level_step (1/16 dB) to the tuner gain the IF sees, as a change of
  // the received level would.
  class cdm_adc_driver;
    virtual cdm_pin_if                  vif;
    cdm_adc_source                      source;
    int unsigned                        phase;
    event                               strobe;
    logic              [AGC_GAIN_W-1:0] gain;
    int                                 level_step;

    function new(virtual cdm_pin_if vif, cdm_adc_source source);
      this.vif = vif;
      this.source = source;
      phase = 0;
      gain = 12'h800;
      level_step = 0;
    endfunction

    function logic [AGC_GAIN_W-1:0] tuner_word();
      int word = int'(gain) + level_step;
      if (word < 0) word = 0;
      if (word > (1 << AGC_GAIN_W) - 1) word = (1 << AGC_GAIN_W) - 1;
      return AGC_GAIN_W'(word);
    endfunction

    task automatic run();
      vif.adc_valid = 1'b0;
      vif.adc_data  = '0;
      forever begin
        @(negedge vif.clk);
        if (phase == 0) begin
          if (!$isunknown(vif.agc_gain)) gain = vif.agc_gain;
          vif.adc_data  = ADC_W'(source.next_sample(tuner_word()));
          vif.adc_valid = 1'b1;
          ->strobe;
        end else begin
          vif.adc_valid = 1'b0;
        end
        phase = (phase + 1) % ADC_PERIOD;
      end
    endtask
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================
  class cdm_top_env;
    string                   name;
    string                   outdir;
    virtual cdm_pin_if       pins;
    virtual cdm_apb_if       apb_vif;
    virtual cdm_ts_if        ts_vif;
    longint unsigned         seed;

    cdm_tables               tables;
    cdm_tx_config            config_h;
    cdm_adc_source           source;
    cdm_adc_driver           adc_driver;
    cdm_apb_driver           apb;
    cdm_firmware             firmware;
    cdm_scoreboard           scoreboard;
    cdm_ts_sink              sink;

    int unsigned             errors;
    longint                  cycle;
    logic              [2:0] last_state;
    int unsigned             lock_symbol;
    bit                      expect_drops;
    bit                      retune_pending;
    cdm_top_test             owner;

    // Hold after each rise of o_lock
    bit                      hold_open;
    bit                      hold_excused;
    bit                      lock_not_expected;
    bit                      hold_stalled;
    string                   hold_cause;
    longint                  hold_start;
    longint                  hold_end;
    int unsigned             hold_periods;
    int unsigned             hold_first_packet;
    longint                  hold_stream_start;
    int unsigned             holds_done;
    int unsigned             holds_cut;
    bit                      lock_seen;

    function new(string name, virtual cdm_pin_if pins, virtual cdm_apb_if apb_vif,
                 virtual cdm_ts_if ts_vif);
      this.name = name;
      this.pins = pins;
      this.apb_vif = apb_vif;
      this.ts_vif = ts_vif;
      if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
      seed = 1;
      void'($value$plusargs("seed=%d", seed));
      tables = new(TABLES_DIR);
      if (tables.check() != 0) $fatal(1, "table sets break the rules");
      config_h = new(tables);
      errors = 0;
      cycle = 0;
      last_state = 3'd0;
      lock_symbol = 0;
      expect_drops = 1'b0;
      retune_pending = 1'b0;
      hold_open = 1'b0;
      hold_excused = 1'b0;
      lock_not_expected = 1'b0;
      hold_stalled = 1'b0;
      hold_cause = "";
      holds_done = 0;
      holds_cut = 0;
      lock_seen = 1'b0;
    endfunction

    // After the test has set config_h, before channel stages are added
    function void build();
      source = new(config_h);
      adc_driver = new(pins, source);
      apb = new(apb_vif, seed * 3 + 1);
      firmware = new(apb, config_h);
      scoreboard = new(source.tx);
      scoreboard.collect = 1'b1;
      scoreboard.sampling_offset_ppm = source.sampling_offset_ppm;
      reference_tx_h = source.tx;
      lock_invariant().attach(name, source);
      sink = new(ts_vif, pins, scoreboard, seed * 5 + 2);
    endfunction

    function int unsigned symbol_clocks();
      return (config_h.nu() + config_h.ng()) * 288 / bandwidth_mhz(config_h.bandwidth);
    endfunction

    function real symbols_now();
      return real'(cycle) / symbol_clocks();
    endfunction

    function void fail(string message);
      $error("%s: %s", name, message);
      errors++;
    endfunction

    // Returns at the ADC strobe that carries the middle of a transmitted symbol
    task automatic wait_mid_symbol();
      real length = real'(config_h.nu() + config_h.ng());
      real middle = length / 2.0;
      real previous;
      real position = source.converter.baseband_time() - length * $floor(
          source.converter.baseband_time() / length);
      do begin
        previous = position;
        @(adc_driver.strobe);
        position = source.converter.baseband_time() - length * $floor(
            source.converter.baseband_time() / length);
      end while (!(previous < middle && position >= middle));
    endtask

    // -------------------------------------------------------------------------
    // Start-up
    // -------------------------------------------------------------------------
    task automatic start();
      source.start({outdir, "/adc"});
      pins.rst_n = 1'b0;
      apb.idle();
      ts_vif.tready = 1'b0;
      fork
        adc_driver.run();
        sink.drive();
        sink.monitor();
        count_cycles();
        watch_lock();
      join_none
      repeat (20) @(negedge pins.clk);
      release_reset();
      firmware.start();
      $display("%s: firmware done at symbol %.1f, %s", name, symbols_now(), config_h.describe());
    endtask

    local task automatic count_cycles();
      forever begin
        @(posedge pins.clk);
        cycle++;
      end
    endtask

    // Reset rises with an ADC strobe, and an APB setup cycle starts in the
    // same cycle, so both meet the first cycle after reset. That access is a
    // read of ID, or with write_first a write of IRQ_ENABLE read back after.
    task automatic release_reset(bit write_first = 1'b0);
      @(adc_driver.strobe);
      repeat (ADC_PERIOD) @(negedge pins.clk);
      pins.rst_n = 1'b1;
      if (write_first) begin
        apb.write(IRQ_ENABLE, IRQ_ENABLE_LOCK_LOST_MASK, 4'hF, APB_OKAY, 1'b1);
        apb.read_expect(IRQ_ENABLE, IRQ_ENABLE_LOCK_LOST_MASK);
      end else begin
        apb.read_expect_at_edge(ID, ID_RESET);
      end
    endtask

    // -------------------------------------------------------------------------
    // Hold after lock
    // -------------------------------------------------------------------------
    // The larger period count of the carrier and sampling loops, from the
    // detector words that firmware has written
    function int unsigned hold_period_count();
      int unsigned carrier = invariant_periods(apb.programmed(CAR_DET, CAR_DET_RESET));
      int unsigned sampling = invariant_periods(apb.programmed(SAM_DET, SAM_DET_RESET));
      return (carrier > sampling) ? carrier : sampling;
    endfunction

    // A test calls this before it applies a change that may take lock away
    // (a channel switch, a fade, a lock setting). The cause covers every fall
    // of o_lock until lock rises again, or to the end with whole_run set, for
    // a channel on which lock is only reported.
    function void allow_lock_loss(string cause, bit whole_run = 1'b0);
      hold_excused = 1'b1;
      hold_cause = cause;
      if (whole_run) lock_not_expected = 1'b1;
      $display("%s: loss of lock allowed from symbol %.1f%s, %s", name, symbols_now(),
               whole_run ? " to the end" : "", cause);
    endfunction

    local task automatic watch_lock();
      bit lock;
      bit released = 1'b0;
      forever begin
        @(posedge pins.clk);

        // o_lock is unknown until the first reset has acted
        if (!released) begin
          if (pins.rst_n !== 1'b1) continue;
          released = 1'b1;
        end
        lock = (pins.lock === 1'b1);
        if (lock && !lock_seen) open_hold();
        else if (!lock && lock_seen) lock_fell();
        else if (hold_open) begin
          if (sink.force_stall) hold_stalled = 1'b1;
          if (hold_stream_start < 0 && packets_seen() != hold_first_packet) begin
            hold_stream_start = cycle;
            hold_first_packet = packets_seen();
          end
          if (cycle >= hold_end) close_hold();
        end
        lock_seen = lock;
      end
    endtask

    local function int unsigned packets_seen();
      return scoreboard.delivered + scoreboard.missing;
    endfunction

    local function void open_hold();
      hold_periods = hold_period_count();
      hold_start = cycle;
      hold_end = cycle + longint'(hold_periods + HOLD_EXTRA_SYMBOLS) * symbol_clocks();
      hold_first_packet = packets_seen();
      hold_stream_start = -1;
      hold_open = 1'b1;
      hold_excused = lock_not_expected;
      hold_stalled = 1'b0;
      if (!lock_not_expected) hold_cause = "";
    endfunction

    local function void lock_fell();
      real held = real'(cycle - hold_start) / symbol_clocks();
      if (!hold_open) return;
      hold_open = 1'b0;
      holds_cut++;
      if (hold_excused) begin
        $display("%s: o_lock fell %.2f symbols into the hold from symbol %.1f, allowed (%s)", name,
                 held, real'(hold_start) / symbol_clocks(), hold_cause);
      end else begin
        fail($sformatf("o_lock fell %.2f symbols after it rose at symbol %.1f, hold %0d symbols",
                       held, real'(hold_start) / symbol_clocks(), hold_periods + HOLD_EXTRA_SYMBOLS));
      end
    endfunction

    // From its first packet in the hold the stream runs at the multiplex's
    // packet rate. The first packet may come well after the rise, because
    // the outer decoder starts its output at a group start after the Forney
    // fill. Two packets are allowed for those cut by the ends.
    local function void close_hold();
      real         length = real'(hold_end - hold_start) / symbol_clocks();
      real         rate = real'(config_h.info_bits_per_symbol()) / real'(CODEWORD_BYTES * 8);
      real         streaming;
      int unsigned packets;
      int          minimum;
      bit          checked = !hold_stalled && !hold_excused;
      hold_open = 1'b0;
      holds_done++;
      streaming = (hold_stream_start < 0) ? 0.0 : real'(hold_end - hold_stream_start) / symbol_clocks();
      packets = (hold_stream_start < 0) ? 0 : packets_seen() - hold_first_packet + 1;
      minimum = int'($floor(rate * streaming)) - 2;
      $display("METRIC %s hold from %.1f for %.1f symbols, N %0d, first packet after %.1f, packets %0d minimum %0d%s",
               name, real'(hold_start) / symbol_clocks(), length, hold_periods, length - streaming,
               packets, minimum, hold_stalled ? ", sink stalled" : (hold_excused ? ", cause applied" : ""));
      if (checked && hold_stream_start < 0) begin
        fail($sformatf("no packet in the hold from symbol %.1f", real'(hold_start) / symbol_clocks()));
      end else if (checked && int'(packets) < minimum) begin
        fail($sformatf("%0d packets in the hold from symbol %.1f, at least %0d expected", packets,
                       real'(hold_start) / symbol_clocks(), minimum));
      end
    endfunction

    // Runs a hold still open to its end, with every checker on. The watchdog
    // moves out with it, by the hold and eight symbols for the final reads.
    task automatic finish_hold();
      longint     needed;
      logic [2:0] state;
      bit         lock;
      if (!hold_open || lock_not_expected) return;
      $display("%s: holding lock from symbol %.1f to %.1f", name, symbols_now(),
               real'(hold_end) / symbol_clocks());
      needed = hold_end + 8 * longint'(symbol_clocks());
      if (owner != null && owner.watchdog_cycles > 0 && owner.watchdog_cycles < needed)
        owner.watchdog_cycles = needed;
      while (hold_open) begin
        repeat (symbol_clocks() / 4) begin
          @(posedge pins.clk);
          if (!hold_open) break;
        end
        if (hold_open) poll_state(state, lock);
      end
    endtask

    // -------------------------------------------------------------------------
    // Progress
    // -------------------------------------------------------------------------
    task automatic poll_state(output logic [2:0] state, output bit lock);
      firmware.lock_state(state, lock);
      if (lock && (int'(state) != LOCK_STATE_LOCKED)) begin
        fail($sformatf("LOCK_STATE.lock %0d in state %0d", lock, state));
      end

      // LOCKED keeps o_lock low only while the latest profile does not fit
      if (!lock && (int'(state) == LOCK_STATE_LOCKED)) begin
        logic [31:0] loop_status;
        logic [ 2:0] state_again;
        bit          lock_again;
        firmware.read_register(LOOP_STATUS, loop_status);
        firmware.lock_state(state_again, lock_again);
        if (loop_status[LOOP_STATUS_TIM_FIT_SHIFT] && !lock_again &&
            (int'(state_again) == LOCK_STATE_LOCKED)) begin
          fail($sformatf("LOCK_STATE.lock 0 in state %0d with LOOP_STATUS.tim_fit 1", state));
        end
      end
      if (pins.lock !== lock && state == last_state) begin
        fail($sformatf("o_lock %b while LOCK_STATE.lock reads %0d", pins.lock, lock));
      end
      if (state != last_state) begin
        $display("%s: lock state %s at symbol %.1f", name, state_name(state), symbols_now());
        cover_lock_change(last_state, state);
        last_state = state;
      end
    endtask

    // A restart enters AGC from a later state and a relock steps back
    // without a flush. A retune is sampled where the test writes it.
    local function void cover_lock_change(logic [2:0] previous, logic [2:0] state);
      coverage().lock_state(int'(state));
      if (int'(state) == LOCK_STATE_AGC && int'(previous) >= LOCK_STATE_AGC && !retune_pending) begin
        case (int'(previous))
          LOCK_STATE_AGC:        coverage().lock_change(LOCK_EVENT_RESTART_AGC);
          LOCK_STATE_CP_SEARCH:  coverage().lock_change(LOCK_EVENT_RESTART_CP);
          LOCK_STATE_INT_SEARCH: coverage().lock_change(LOCK_EVENT_RESTART_INT);
          LOCK_STATE_LOOP:       coverage().lock_change(LOCK_EVENT_RESTART_LOOP);
          LOCK_STATE_FILL:       coverage().lock_change(LOCK_EVENT_RESTART_FILL);
          default:               coverage().lock_change(LOCK_EVENT_RESTART_SYNC);
        endcase
      end
      if (int'(state) >= LOCK_STATE_LOOP && int'(state) < int'(previous)) begin
        coverage().lock_change(LOCK_EVENT_RELOCK);
        if (int'(previous) == LOCK_STATE_LOCKED && int'(state) == LOCK_STATE_SYNC) begin
          coverage().lock_change(LOCK_EVENT_SYNC_LOSS);
        end
      end
      retune_pending = 1'b0;
    endfunction

    task automatic retune();
      $display("%s: retune at symbol %.1f", name, symbols_now());
      coverage().lock_change(LOCK_EVENT_RETUNE);
      if (sink.in_packet()) coverage().fifo(FIFO_EVENT_FLUSH_IN_PACKET);
      retune_pending = 1'b1;
      allow_lock_loss("retune");
      scoreboard.allow_gap();
      apb.write(CTRL, CTRL_ACQ_ENABLE_MASK | CTRL_RETUNE_MASK);
    endtask

    task automatic wait_lock(int unsigned max_symbols, output bit locked);
      logic [2:0] state;
      bit         lock;
      real        limit = symbols_now() + max_symbols;
      locked = 1'b0;
      while (symbols_now() < limit) begin
        repeat (symbol_clocks() / 4) @(posedge pins.clk);
        poll_state(state, lock);
        if (lock) begin
          locked = 1'b1;
          lock_symbol = int'(symbols_now());
          check_lock_interrupt();
          return;
        end
      end
      fail($sformatf("no lock within %0d symbols, stopped in %s", max_symbols, state_name(state)));
      report_progress();
    endtask

    task automatic wait_packets(int unsigned count, int unsigned max_symbols, output bit done);
      string       progress;
      logic  [2:0] state;
      bit          lock;
      real         limit = symbols_now() + max_symbols;
      done = 1'b0;
      while (symbols_now() < limit) begin
        repeat (symbol_clocks() / 4) @(posedge pins.clk);
        poll_state(state, lock);
        if (scoreboard.since_gap >= count) begin
          done = 1'b1;
          return;
        end
      end
      progress = $sformatf("%0d of %0d packets", scoreboard.since_gap, count);
      fail($sformatf(
           "%s within %0d symbols, stopped in %s", progress, max_symbols, state_name(state)));
      report_progress();
    endtask

    // lock_gained is enabled, so o_irq is high until every bit is cleared
    task automatic check_lock_interrupt();
      logic [31:0] value;
      firmware.read_register(IRQ_STATUS, value);
      if (!value[IRQ_STATUS_LOCK_GAINED_SHIFT]) fail("IRQ_STATUS.lock_gained clear after lock");
      if (pins.irq !== 1'b1) fail("o_irq low with lock_gained pending");
      apb.write(IRQ_STATUS,
                IRQ_STATUS_LOCK_GAINED_MASK | IRQ_STATUS_LOCK_LOST_MASK |
                IRQ_STATUS_FIFO_DROP_MASK | IRQ_STATUS_BER_DONE_MASK);
      if (pins.irq !== 1'b0) fail("o_irq high in the cycle after IRQ_STATUS was cleared");
    endtask

    // Where the chain stopped
    task automatic report_progress();
      string        silent = boundary_stats().first_silent();
      logic  [31:0] value;
      boundary_stats().report();
      if (silent != "") $display("%s: first silent boundary stream: %s", name, silent);
      firmware.read_register(FE_STATUS, value);
      $display("%s: FE_STATUS 0x%08h, o_agc_gain 0x%03h", name, value, pins.agc_gain);
      firmware.read_register(ACQ_STATUS, value);
      $display("%s: ACQ_STATUS 0x%08h", name, value);
      firmware.read_register(CHEST_STATUS, value);
      $display("%s: CHEST_STATUS 0x%08h", name, value);
      firmware.read_register(OUTER_STATUS, value);
      $display("%s: OUTER_STATUS 0x%08h", name, value);
      firmware.read_register(RESTART_COUNT, value);
      $display("%s: RESTART_COUNT %0d", name, value);
      firmware.read_register(SDM_ERASED, value);
      $display("%s: SDM_ERASED %0d", name, value);
      firmware.read_register(PACKET_COUNT, value);
      $display("%s: PACKET_COUNT %0d", name, value);
      $display("%s: %s", name, scoreboard.summary());
      if (bit_checker_h != null) $display("%s: decoded bits, %s", name, bit_checker_h.summary());
    endtask

    // -------------------------------------------------------------------------
    // Resets in mid-traffic
    // -------------------------------------------------------------------------
    task automatic wait_packet_on_stream(int unsigned max_symbols);
      real limit = symbols_now() + max_symbols;
      while (!sink.in_packet() && symbols_now() < limit) @(posedge pins.clk);
      if (!sink.in_packet()) fail("no packet on the stream to reset under");
    endtask

    task automatic hard_reset(int unsigned hold_cycles, bit under_packet = 1'b1,
                              bit write_first = 1'b0);
      if (under_packet) wait_packet_on_stream(8);
      $display("%s: i_rst_n low at symbol %.1f, %0d bytes into a packet", name, symbols_now(),
               sink.bytes_held());
      allow_lock_loss("hard reset");
      @(negedge pins.clk);
      pins.rst_n = 1'b0;
      apb.forget_writes();
      repeat (hold_cycles) @(negedge pins.clk);
      scoreboard.allow_gap();
      release_reset(write_first);

      // Registers and position lists are back at reset, the banks are kept
      apb.read_expect(LOCK_STATE, LOCK_STATE_RESET);
      apb.read_expect(TX_CFG, TX_CFG_RESET);
      apb.read_expect(TABLE_CP_2K_BASE, 32'h0);
      firmware.load_position_lists();
      firmware.program_registers();
      firmware.enable_acquisition();
      last_state = 3'd0;
    endtask

    // The clearing write completes one cycle before an ADC strobe, so the
    // strobe, an APB setup and a ready sink meet the first cycle after it.
    task automatic soft_reset(int unsigned hold_symbols, bit under_packet = 1'b1);
      logic [2:0] state;
      bit         lock;
      if (under_packet) wait_packet_on_stream(8);
      $display("%s: soft reset at symbol %.1f%s", name, symbols_now(),
               sink.in_packet() ? ", inside a packet" : "");
      if (sink.in_packet()) coverage().fifo(FIFO_EVENT_FLUSH_IN_PACKET);
      allow_lock_loss("soft reset");
      apb.write(CTRL, CTRL_ACQ_ENABLE_MASK | CTRL_SOFT_RESET_MASK);
      poll_state(state, lock);
      if (int'(state) != LOCK_STATE_IDLE || lock)
        fail($sformatf("state %0d during soft reset", state));
      repeat (hold_symbols * symbol_clocks()) @(posedge pins.clk);
      if (sink.in_packet()) fail("packet left unfinished during soft reset");
      scoreboard.allow_gap();

      @(adc_driver.strobe);
      sink.force_ready = 1'b1;
      repeat (ADC_PERIOD - 2) @(negedge pins.clk);
      apb.write(CTRL, CTRL_ACQ_ENABLE_MASK, 4'hF, APB_OKAY, 1'b1);
      apb.read_expect_at_edge(CTRL, CTRL_ACQ_ENABLE_MASK);
      sink.force_ready = 1'b0;
      last_state = 3'd0;
    endtask

    // -------------------------------------------------------------------------
    // Verdict
    // -------------------------------------------------------------------------
    // Info bit i lies in byte PREROLL_BYTES + i / 8 of the interleaved stream,
    // and interleaved byte p holds byte p - (p mod 12) * 204 of the RS stream.
    // Each codeword whose 204 bytes were all checked is sampled with its
    // count of wrong bytes. The first whole codeword after each restart of
    // the decoded bits gives the group phase at which the sync search began.
    local function void cover_codewords();
      localparam longint CODEWORD = 204;
      localparam longint SPREAD = (FORNEY_BRANCHES - 1) * CODEWORD;
      int unsigned wrong[longint];
      bit          seen [longint];
      longint      first_byte;
      longint      last_byte;
      longint      codeword;
      longint      interleaved;
      if (bit_checker_h == null) return;
      foreach (bit_checker_h.error_positions[i]) begin
        interleaved = PREROLL_BYTES + bit_checker_h.error_positions[i] / 8;
        if (seen.exists(interleaved)) continue;
        seen[interleaved] = 1'b1;
        codeword = (interleaved - (interleaved % FORNEY_BRANCHES) * CODEWORD) / CODEWORD;
        wrong[codeword] = wrong.exists(codeword) ? wrong[codeword] + 1 : 1;
      end
      foreach (bit_checker_h.span_start[s]) begin
        first_byte = PREROLL_BYTES + (bit_checker_h.span_start[s] + 7) / 8;
        last_byte  = PREROLL_BYTES + bit_checker_h.span_end[s] / 8 - 1;
        coverage().sync_phase(int'(((first_byte + CODEWORD - 1) / CODEWORD) % 8));
        for (codeword = (first_byte + CODEWORD - 1) / CODEWORD;
             codeword * CODEWORD + CODEWORD - 1 + SPREAD <= last_byte; codeword++) begin
          coverage().codeword(wrong.exists(codeword) ? wrong[codeword] : 0);
        end
      end
    endfunction
    task automatic finish(int unsigned min_packets, bit require_clean = 1'b1);
      logic [31:0] value;
      int unsigned total;
      bit          overrun;

      finish_hold();
      $display("METRIC %s holds %0d completed %0d cut", name, holds_done, holds_cut);
      firmware.read_register(FFT_OVERRUN, value);
      overrun = (value != 0);
      firmware.read_register(SDM_ERASED, value);
      if (value != 0) fail($sformatf("SDM_ERASED %0d", value));
      coverage().end_of_test(overrun, value != 0);
      cover_codewords();
      firmware.read_register(DROP_COUNT, value);
      $display("%s: DROP_COUNT %0d, %0d packets missing from the stream", name, value,
               scoreboard.missing);
      if (!expect_drops && value != 0) fail($sformatf("DROP_COUNT %0d", value));
      if (expect_drops && value == 0) fail("no packet dropped");
      if (expect_drops && value != scoreboard.missing) begin
        fail($sformatf("DROP_COUNT %0d, but %0d packets are missing from the stream", value,
                       scoreboard.missing));
      end
      firmware.read_register(UNCORRECTABLE, value);
      $display("%s: UNCORRECTABLE %0d", name, value);
      if (require_clean && value != 0) fail($sformatf("UNCORRECTABLE %0d", value));
      firmware.read_register(PACKET_COUNT, value);
      $display("%s: PACKET_COUNT %0d", name, value);
      if (scoreboard.delivered < min_packets) begin
        fail($sformatf(
             "%0d packets delivered, expected at least %0d", scoreboard.delivered, min_packets));
      end
      if (require_clean && scoreboard.flagged != 0) begin
        fail($sformatf("%0d flagged packets on a clean channel", scoreboard.flagged));
      end
      if (soft_checker_h != null && soft_checker_h.pairs_checked == 0) begin
        fail("no depunctured pair was checked against the equalized cells");
      end

      source.finish();
      source.write_packets({outdir, "/packets.hex"});
      $display("%s: %0d ADC samples, %0d clipped", name, source.samples, source.adc.clip_count);
      $display("%s: %s", name, scoreboard.summary());
      if (soft_checker_h != null) $display("%s: soft metrics, %s", name, soft_checker_h.summary());
      if (bit_checker_h != null) $display("%s: decoded bits, %s", name, bit_checker_h.summary());
      $display("METRIC %s lock_symbol %0d packets %0d flagged %0d symbols %.1f", name, lock_symbol,
               scoreboard.delivered, scoreboard.flagged, symbols_now());

      total = errors + apb.errors + firmware.errors + sink.errors + scoreboard.errors +
          int'(boundary_stats().total_errors()) + assertion_failures + lock_invariant().report();
      if (soft_checker_h != null) total += soft_checker_h.failures();
      if (total == 0) $display("TEST PASSED");
      else $error("%s: %0d failures", name, total);
      $finish;
    endtask
  endclass

  // ===========================================================================
  // Test base
  // ===========================================================================
  // Every top-level test derives from this class and is built into the one
  // testbench. The free interfaces reach no DUT port and serve checker
  // self-tests that drive a stream themselves.
  virtual class cdm_top_test;
    string             name;
    longint            watchdog_cycles;
    virtual cdm_pin_if pins;
    virtual cdm_apb_if apb_vif;
    virtual cdm_ts_if  ts_vif;
    virtual cdm_pin_if free_pins;
    virtual cdm_ts_if  free_ts;

    function new(string name);
      this.name = name;
      watchdog_cycles = 64'd24_000_000;
    endfunction

    function void connect(virtual cdm_pin_if pins, virtual cdm_apb_if apb_vif,
                          virtual cdm_ts_if ts_vif, virtual cdm_pin_if free_pins,
                          virtual cdm_ts_if free_ts);
      this.pins = pins;
      this.apb_vif = apb_vif;
      this.ts_vif = ts_vif;
      this.free_pins = free_pins;
      this.free_ts = free_ts;
    endfunction

    // An environment on the DUT's interfaces
    function cdm_top_env new_env();
      cdm_top_env env = new(name, pins, apb_vif, ts_vif);
      env.owner = this;
      return env;
    endfunction

    pure virtual task body();
  endclass

  // ===========================================================================
  // Transmission mode test
  // ===========================================================================
  // Lock on one mode, then min_packets packets, each correct and in order.
  // A derived test sets the mode fields in its constructor and may add a
  // step after lock in stimulus().
  class cdm_mode_test extends cdm_top_test;
    mode_e       mode;
    guard_e      guard;
    bandwidth_e  bandwidth;
    const_e      constellation;
    rate_e       rate;
    int unsigned lock_symbols;
    int unsigned packet_symbols;
    int unsigned extra_symbols;
    int unsigned min_packets;
    cdm_top_env  env;

    function new(string name);
      super.new(name);
      mode = MODE_2K;
      guard = GUARD_1_4;
      bandwidth = BW_8MHZ;
      constellation = CONST_QPSK;
      rate = RATE_1_2;
      lock_symbols = 150;
      packet_symbols = 60;
      extra_symbols = 0;
      min_packets = 24;
    endfunction

    virtual function void configure(cdm_tx_config config_h);
      config_h.mode = mode;
      config_h.guard = guard;
      config_h.bandwidth = bandwidth;
      config_h.constellation = constellation;
      config_h.rate = rate;
    endfunction

    // Channel stages, after env.build()
    virtual function void add_channel();
    endfunction

    // Runs once lock and the first packets are in
    virtual task stimulus();
    endtask

    // Waits for count more packets in sequence
    task automatic more_packets(int unsigned count, int unsigned max_symbols, output bit done);
      env.wait_packets(env.scoreboard.since_gap + count, max_symbols, done);
    endtask

    task body();
      bit locked;
      bit done;

      env = new_env();
      configure(env.config_h);
      watchdog_cycles = longint'(lock_symbols + packet_symbols + extra_symbols + 20) *
          env.symbol_clocks();
      env.build();
      add_channel();
      env.start();
      env.wait_lock(lock_symbols, locked);
      if (locked) env.wait_packets(min_packets, packet_symbols, done);
      if (locked && done) stimulus();
      env.finish(min_packets);
    endtask
  endclass

endpackage
