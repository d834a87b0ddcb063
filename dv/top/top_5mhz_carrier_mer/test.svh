// =============================================================================
// test.svh : per-carrier MER at 5 MHz with an ADC DC offset
// =============================================================================

class top_5mhz_carrier_mer extends cdm_top_test;
  localparam int unsigned LOCK_SYMBOLS = 150;
  localparam int unsigned MIN_PACKETS = 24;
  localparam int unsigned CARRIER_LOG2 = 6;
  localparam real CN_DB = 25.0;
  localparam real DC_OFFSET = 40.0;
  localparam real COMB_LIMIT_DB = 0.3;
  localparam real NEIGHBOUR_LIMIT_DB = 2.0;

  // DC of the ADC lands at +2.29 MHz at 5 MHz, carrier 852 + 819
  localparam int unsigned DC_CARRIER = 1671;
  localparam int unsigned NEIGHBOURS = 10;

  function new();
    super.new("top_5mhz_carrier_mer");
    watchdog_cycles = 64'd40_000_000;
  endfunction

  task body();
    cdm_top_env  env;
    bit          locked;
    bit          done;
    logic [31:0] value;
    real         limit;
    real         mer            [K_2K];
    bit          measured       [K_2K];
    cell_e       types          [];
    bit          continual      [K_2K];
    bit          tps_carrier    [K_2K];
    real         sums           [2];
    int unsigned counts         [2];
    real         comb;
    real         around = 0.0;
    int unsigned around_count = 0;

    env = new_env();
    env.config_h.bandwidth = BW_5MHZ;
    env.build();
    env.source.adc.dc_offset = DC_OFFSET;
    env.source.channel.add_noise(CN_DB, env.seed * 7 + 3);
    env.firmware.add_write(MER_CFG, cdm_mer_check::config_value(2, CARRIER_LOG2));
    env.start();
    env.wait_lock(LOCK_SYMBOLS, locked);
    if (!locked) begin
      env.finish(MIN_PACKETS);
      return;
    end

    env.apb.write(IRQ_STATUS, IRQ_STATUS_MER_DONE_MASK);
    env.apb.write(MEAS_CMD, MEAS_CMD_CARRIER_ARM_MASK);
    limit = env.symbols_now() + (1 << CARRIER_LOG2) + 12;
    done = 1'b0;
    while (env.symbols_now() < limit && !done) begin
      repeat (env.symbol_clocks() / 2) @(posedge env.pins.clk);
      env.firmware.read_register(MEAS_STATUS, value);
      done = value[MEAS_STATUS_CARRIER_DONE_SHIFT];
    end
    if (!done) env.fail("per-carrier MER not done in time");
    env.firmware.read_register(IRQ_RAW, value);
    if (done && !value[IRQ_RAW_MER_DONE_SHIFT]) env.fail("IRQ_RAW.mer_done clear with a result held");

    // Carrier classes from the position lists
    foreach (continual[k]) begin
      continual[k] = 1'b0;
      tps_carrier[k] = 1'b0;
    end
    foreach (env.config_h.tables.cp_2k[i]) continual[env.config_h.tables.cp_2k[i]] = 1'b1;
    foreach (env.config_h.tables.tps_2k[i]) tps_carrier[env.config_h.tables.tps_2k[i]] = 1'b1;

    sums = '{0.0, 0.0};
    counts = '{0, 0};
    for (int unsigned k = 0; k < K_2K; k++) begin
      env.apb.read(TABLE_CARRIER_MER_BASE + 4 * k, value);
      if (continual[k]) coverage().carrier_mer(CARRIER_CONTINUAL_PILOT);
      else if (!tps_carrier[k]) coverage().carrier_mer(k % 3 == 0 ? CARRIER_SCATTERED_PILOT : CARRIER_DATA);
      measured[k] = !value[31];
      mer[k] = real'(value[15:0]) / 256.0;
      if (measured[k] == (continual[k] || tps_carrier[k])) begin
        env.fail($sformatf("carrier %0d reads %s", k, measured[k] ? "measured" : "not measured"));
      end
      if (measured[k]) begin
        sums[k%3 == 0] += mer[k];
        counts[k%3 == 0]++;
      end
    end
    comb = sums[1] / counts[1] - sums[0] / counts[0];
    for (int unsigned k = DC_CARRIER - NEIGHBOURS; k <= DC_CARRIER + NEIGHBOURS; k++) begin
      if (k != DC_CARRIER && measured[k]) begin
        around += mer[k];
        around_count++;
      end
    end
    around = around / around_count;
    $display("METRIC %s scattered %.2f other %.2f comb %.2f carrier_%0d %.2f neighbours %.2f", name,
             sums[1] / counts[1], sums[0] / counts[0], comb, DC_CARRIER, mer[DC_CARRIER], around);
    if (comb > COMB_LIMIT_DB || comb < -COMB_LIMIT_DB) begin
      env.fail($sformatf("scattered-pilot carriers read %.2f dB apart from the others", comb));
    end
    if (mer[DC_CARRIER] - around > NEIGHBOUR_LIMIT_DB || around - mer[DC_CARRIER] > NEIGHBOUR_LIMIT_DB)
      env.fail($sformatf("carrier %0d reads %.2f dB, its neighbours %.2f dB", DC_CARRIER,
                         mer[DC_CARRIER], around));
    env.wait_packets(MIN_PACKETS, 40, done);
    env.finish(MIN_PACKETS);
  endtask
endclass
