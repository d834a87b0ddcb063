// =============================================================================
// cdm_env_pkg.sv : top-level test environment
// =============================================================================

package cdm_env_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_tx_pkg::*;
  import cdm_chan_pkg::*;
  import cdm_fw_pkg::*;
  import cdm_ts_pkg::*;
  import cdm_mon_pkg::*;

  localparam string TABLES_DIR = "dv/tests/cases";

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
  // applies the present o_agc_gain to the IF before the ADC.
  class cdm_adc_driver;
    virtual cdm_pin_if                  vif;
    cdm_adc_source                      source;
    int unsigned                        phase;
    event                               strobe;
    logic              [AGC_GAIN_W-1:0] gain;

    function new(virtual cdm_pin_if vif, cdm_adc_source source);
      this.vif = vif;
      this.source = source;
      phase = 0;
      gain = 12'h800;
    endfunction

    task automatic run();
      vif.adc_valid = 1'b0;
      vif.adc_data  = '0;
      forever begin
        @(negedge vif.clk);
        if (phase == 0) begin
          if (!$isunknown(vif.agc_gain)) gain = vif.agc_gain;
          vif.adc_data  = ADC_W'(source.next_sample(gain));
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
    endfunction

    // After the test has set config_h, before channel stages are added
    function void build();
      source = new(config_h);
      adc_driver = new(pins, source);
      apb = new(apb_vif, seed * 3 + 1);
      firmware = new(apb, config_h);
      scoreboard = new(source.tx);
      reference_tx_h = source.tx;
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
    // same cycle, so both meet the first cycle after reset.
    task automatic release_reset();
      @(adc_driver.strobe);
      repeat (ADC_PERIOD) @(negedge pins.clk);
      pins.rst_n = 1'b1;
      apb.read_expect_at_edge(ID, ID_RESET);
    endtask

    // -------------------------------------------------------------------------
    // Progress
    // -------------------------------------------------------------------------
    task automatic poll_state(output logic [2:0] state, output bit lock);
      firmware.lock_state(state, lock);
      if (lock != (int'(state) == LOCK_STATE_LOCKED)) begin
        fail($sformatf("LOCK_STATE.lock %0d in state %0d", lock, state));
      end
      if (pins.lock !== lock && state == last_state) begin
        fail($sformatf("o_lock %b while LOCK_STATE.lock reads %0d", pins.lock, lock));
      end
      if (state != last_state) begin
        $display("%s: lock state %s at symbol %.1f", name, state_name(state), symbols_now());
        last_state = state;
      end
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

    task automatic hard_reset(int unsigned hold_cycles);
      wait_packet_on_stream(8);
      $display("%s: i_rst_n low at symbol %.1f, %0d bytes into a packet", name, symbols_now(),
               sink.bytes_held());
      @(negedge pins.clk);
      pins.rst_n = 1'b0;
      repeat (hold_cycles) @(negedge pins.clk);
      scoreboard.allow_gap();
      release_reset();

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
    task automatic soft_reset(int unsigned hold_symbols);
      logic [2:0] state;
      bit         lock;
      wait_packet_on_stream(8);
      $display("%s: soft reset at symbol %.1f%s", name, symbols_now(),
               sink.in_packet() ? ", inside a packet" : "");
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
    task automatic finish(int unsigned min_packets, bit require_clean = 1'b1);
      logic [31:0] value;
      int unsigned total;

      firmware.read_register(SDM_ERASED, value);
      if (value != 0) fail($sformatf("SDM_ERASED %0d", value));
      firmware.read_register(DROP_COUNT, value);
      if (value != 0) fail($sformatf("DROP_COUNT %0d", value));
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
          int'(boundary_stats().total_errors()) + assertion_failures;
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
      return env;
    endfunction

    pure virtual task body();
  endclass

endpackage
