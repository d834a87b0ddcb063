// =============================================================================
// test.svh : i_rst_n low for one cycle, before lock and under traffic
// =============================================================================

// Firmware loads the seeds and the TPS sync word and reads them back, then
// i_rst_n is low at exactly one rising edge. The first cycle after it holds
// an APB read of ED_SEED, every RW field reads its reset value, and the block
// locks again once firmware has loaded it. The second reset falls inside a
// packet while locked.
class top_2k_reset_one_cycle extends cdm_mode_test;
  localparam int unsigned PACKET_WAIT_SYMBOLS = 8;

  function new();
    super.new("top_2k_reset_one_cycle");
    min_packets = 24;
    extra_symbols = lock_symbols + packet_symbols;
  endfunction

  // Reset values of every RW field, of the lock state and of the position
  // lists, after the read of the first cycle
  local task automatic check_reset_values(string label);
    logic [31:0] data;
    int unsigned wrong = 0;
    foreach (REG_OFFSET[i]) begin
      if (REG_RW_MASK[i] == 0) continue;
      env.apb.read(REG_OFFSET[i], data);
      if ((data & REG_RW_MASK[i]) !== (REG_RESET[i] & REG_RW_MASK[i])) begin
        env.fail($sformatf("%s: register 0x%03h reads 0x%08h, reset value 0x%08h under 0x%08h",
                           label, REG_OFFSET[i], data, REG_RESET[i], REG_RW_MASK[i]));
        wrong++;
      end
    end
    env.apb.read_expect(ED_SEED, ED_SEED_RESET);
    env.apb.read_expect(CHEST_CFG, CHEST_CFG_RESET);
    env.apb.read_expect(TPS_SYNC, TPS_SYNC_RESET);
    env.apb.read_expect(LOCK_STATE, LOCK_STATE_RESET);
    env.apb.read_expect(RESTART_COUNT, RESTART_COUNT_RESET);
    env.apb.read_expect(IRQ_STATUS, IRQ_STATUS_RESET);
    env.apb.read_expect(TABLE_CP_2K_BASE, 32'h0);
    env.apb.read_expect(TABLE_TPS_2K_BASE, 32'h0);
    $display("METRIC %s %s registers_checked %0d wrong %0d", name, label, REG_COUNT, wrong);
  endtask

  // i_rst_n falls and rises on falling edges one clock apart, so exactly one
  // rising edge samples it low. The APB setup cycle starts at the rise.
  local task automatic one_cycle_reset(string label);
    $display("%s: i_rst_n low for one cycle at symbol %.2f, %s, %0d bytes into a packet", name,
             env.symbols_now(), label, env.sink.bytes_held());
    env.allow_lock_loss("one-cycle reset");
    @(negedge pins.clk);
    pins.rst_n = 1'b0;
    env.apb.forget_writes();
    @(negedge pins.clk);
    pins.rst_n = 1'b1;
    env.scoreboard.allow_gap();
    env.apb.read_expect_at_edge(ED_SEED, ED_SEED_RESET);
    if (pins.lock !== 1'b0) env.fail($sformatf("%s: o_lock %b after the reset", label, pins.lock));
    if (pins.agc_gain !== AGC_GAIN_W'(AGC_INIT_RESET)) begin
      env.fail($sformatf("%s: o_agc_gain 0x%03h after the reset", label, pins.agc_gain));
    end
    check_reset_values(label);

    // Tables, seeds and the TPS sync word again, then acquisition
    env.firmware.load_tables();
    env.firmware.program_registers();
    env.firmware.enable_acquisition();
    env.last_state = 3'd0;
  endtask

  task body();
    bit locked;
    bit done;

    env = new_env();
    configure(env.config_h);
    watchdog_cycles = longint'(3 * (lock_symbols + packet_symbols) + 40) * env.symbol_clocks();
    env.build();
    env.start();

    // Seeds as firmware left them
    env.apb.read_expect(ED_SEED, 32'(env.config_h.dispersal_seed), ED_SEED_ED_SEED_MASK);
    env.apb.read_expect(CHEST_CFG, 32'(env.config_h.pilot_seed), CHEST_CFG_PILOT_SEED_MASK);
    env.apb.read_expect(TPS_SYNC, 32'(env.config_h.tps_sync), TPS_SYNC_TPS_SYNC_WORD_MASK);
    if (env.config_h.dispersal_seed == 0 || env.config_h.pilot_seed == 0 ||
        env.config_h.tps_sync == 0) begin
      env.fail("a seed or the TPS sync word of the transmitter is 0");
    end

    // Before lock, then in mid-traffic
    one_cycle_reset("before lock");
    env.wait_lock(lock_symbols, locked);
    if (locked) env.wait_packets(min_packets, packet_symbols, done);
    if (locked && done) begin
      env.wait_packet_on_stream(PACKET_WAIT_SYMBOLS);
      one_cycle_reset("locked, inside a packet");
      env.wait_lock(lock_symbols, locked);
      if (locked) env.wait_packets(min_packets, packet_symbols, done);
    end
    env.finish(2 * min_packets);
  endtask
endclass
