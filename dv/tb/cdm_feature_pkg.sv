// =============================================================================
// cdm_feature_pkg.sv : measurement and lock checks shared by feature tests
// =============================================================================

package cdm_feature_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_tx_pkg::*;
  import cdm_chan_pkg::*;
  import cdm_mon_pkg::*;
  import cdm_env_pkg::*;

  // ===========================================================================
  // Averaged MER readout against the equalizer-boundary monitor
  // ===========================================================================
  class cdm_mer_check;
    cdm_top_env  env;
    int unsigned average_symbols;
    int unsigned settle_symbols = 6;
    real         limit_db = 0.3;
    int unsigned points;
    int unsigned failures;

    function new(cdm_top_env env, int unsigned average_log2);
      this.env = env;
      average_symbols = 1 << average_log2;
      points = 0;
      failures = 0;
    endfunction

    static function logic [31:0] config_value(int unsigned average_log2,
                                              int unsigned carrier_log2 = 4);
      logic [31:0] value = '0;
      value[MER_CFG_AVG_LOG2_SHIFT+:4] = 4'(average_log2);
      value[MER_CFG_CARRIER_LOG2_SHIFT+:4] = 4'(carrier_log2);
      return value;
    endfunction

    // Waits for the next completed average and reads it, with the monitor's
    // MER over the same number of symbols, the last ones it measured
    task automatic next_average(output real readout_db, output real monitor_db, output bit ok);
      logic [31:0] first;
      logic [31:0] value;
      logic  [2:0] state;
      bit          lock;
      real         limit = env.symbols_now() + 3 * average_symbols + 4;
      int unsigned last;
      ok = 1'b0;
      env.firmware.read_register(MER_AVERAGE, first);
      while (env.symbols_now() < limit) begin
        repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
        env.firmware.read_register(MER_AVERAGE, value);
        if (value[MER_AVERAGE_VALID_SHIFT] && value != first) begin
          ok = 1'b1;
          break;
        end
      end
      env.poll_state(state, lock);
      readout_db = real'(value[MER_AVERAGE_DB_SHIFT+:16]) / 256.0;
      if (mer_monitor_h == null || mer_monitor_h.measured() < average_symbols) begin
        monitor_db = -1.0;
        ok = 1'b0;
        return;
      end
      last = mer_monitor_h.measured() - 1;
      monitor_db = mer_monitor_h.mer_db(last + 1 - average_symbols, last);
    endtask

    // One C/N point: set the level, let it reach the equalizer, skip one
    // average that may straddle the change, then compare the next
    task automatic point(real cn_db, string label = "");
      real readout_db;
      real monitor_db;
      bit  ok;
      env.source.channel.noise.set_cn(cn_db);
      repeat (settle_symbols * env.symbol_clocks()) @(posedge env.pins.clk);
      next_average(readout_db, monitor_db, ok);
      next_average(readout_db, monitor_db, ok);
      points++;
      $display("METRIC %s mer_point %s cn %.1f readout %.2f monitor %.2f difference %.2f", env.name,
               label, cn_db, readout_db, monitor_db, readout_db - monitor_db);
      if (!ok) begin
        failures++;
        env.fail($sformatf("no fresh MER_AVERAGE at %.1f dB C/N", cn_db));
      end else if (readout_db - monitor_db > limit_db || monitor_db - readout_db > limit_db) begin
        failures++;
        env.fail($sformatf("MER readout %.2f dB against %.2f dB at the equalizer, C/N %.1f dB",
                           readout_db, monitor_db, cn_db));
      end
    endtask

    // Readout against the monitor on the present channel
    task automatic compare(string label);
      real readout_db;
      real monitor_db;
      bit  ok;
      next_average(readout_db, monitor_db, ok);
      next_average(readout_db, monitor_db, ok);
      points++;
      $display("METRIC %s mer_readout %s readout %.2f monitor %.2f difference %.2f", env.name,
               label, readout_db, monitor_db, readout_db - monitor_db);
      if (!ok) begin
        failures++;
        env.fail("no fresh MER_AVERAGE");
      end else if (readout_db - monitor_db > limit_db || monitor_db - readout_db > limit_db) begin
        failures++;
        env.fail($sformatf("MER readout %.2f dB against %.2f dB at the equalizer", readout_db,
                           monitor_db));
      end
    endtask
  endclass

  // ===========================================================================
  // Implementation MER at the equalizer boundary
  // ===========================================================================
  // MER of the symbols measured after the first `skip` following lock, against
  // the transmitted cells
  task automatic check_implementation_mer(cdm_top_env env, int unsigned symbols,
                                          int unsigned skip, real floor_db);
      int unsigned first;
      int unsigned last;
      real         mer;
      real         worst;
      if (mer_monitor_h == null) begin
        env.fail("no MER monitor");
        return;
      end
      first = mer_monitor_h.measured() + skip;
      while (mer_monitor_h.measured() < first + symbols) begin
        repeat (env.symbol_clocks() / 4) @(posedge env.pins.clk);
        if (env.symbols_now() > 400.0) break;
      end
      last = mer_monitor_h.measured() - 1;
      mer = mer_monitor_h.mer_db(first, last);
      worst = mer_monitor_h.worst_symbol_db(first, last);
      $display("METRIC %s equalizer_mer %.2f worst_symbol %.2f symbols %0d unmatched %0d", env.name,
               mer, worst, last + 1 - first, mer_monitor_h.unmatched);
      if (last + 1 < first + symbols) env.fail("too few equalized symbols measured");
      if (!(mer >= floor_db)) env.fail($sformatf("equalizer MER %.2f dB under %.1f dB", mer, floor_db));
  endtask

  // ===========================================================================
  // Loss and return of lock
  // ===========================================================================
  task automatic wait_unlock(cdm_top_env env, real until_symbol, output bit unlocked,
                             output real at_symbol);
    logic [2:0] state;
    bit         lock;
    unlocked = 1'b0;
    at_symbol = -1.0;
    while (env.symbols_now() < until_symbol) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.poll_state(state, lock);
      if (!lock) begin
        unlocked = 1'b1;
        at_symbol = env.symbols_now();
        return;
      end
    end
  endtask

  // Waits until the transmitter has sent `symbols` symbols
  task automatic wait_sent(cdm_top_env env, int unsigned symbols);
    logic [2:0] state;
    bit         lock;
    while (env.source.tx.symbol_count < symbols) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.poll_state(state, lock);
    end
  endtask

endpackage
