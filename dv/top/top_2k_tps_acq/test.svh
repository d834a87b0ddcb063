// =============================================================================
// test.svh : constellation and rate programmed from the TPS bits
// =============================================================================

class top_2k_tps_acq extends cdm_top_test;
  localparam int unsigned TPS_SYMBOLS = 260;
  localparam int unsigned PACKET_SYMBOLS = 80;
  localparam int unsigned MIN_PACKETS = 24;
  localparam int unsigned FRAME_CONFIRM = 1;
  localparam int unsigned SYNC_TIMEOUT = 400;

  function new();
    super.new("top_2k_tps_acq");
    watchdog_cycles = 64'd36_000_000;
  endfunction

  task body();
    cdm_top_env    env;
    cdm_tps_reader tps;
    bit            done;
    logic    [2:0] state;
    bit            lock;
    real           tps_symbol = -1.0;
    real           packet_symbol = -1.0;

    env = new_env();
    env.config_h.constellation = CONST_16QAM;
    env.config_h.rate = RATE_3_4;
    env.config_h.guard = GUARD_1_8;
    env.build();

    // The outer sync step waits longer, because the constellation arrives
    // with the first TPS frame, more than a frame after the start
    env.firmware.tps_driven = 1'b1;
    tps = new(env.apb, env.source.tx, env.symbol_clocks());
    env.firmware.add_write(TPS_CFG, tps.config_value(FRAME_CONFIRM));
    env.firmware.add_write(TO_SYNC, SYNC_TIMEOUT);
    env.start();
    fork
      tps.run();
    join_none

    while (env.symbols_now() < TPS_SYMBOLS && !(tps.frames_read > 0 && tps.last_parity_ok)) begin
      repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
      env.poll_state(state, lock);
    end
    if (tps.frames_read > 0 && tps.last_parity_ok) begin
      tps_symbol = env.symbols_now();
      if (tps.last_fields["constellation"] != int'(env.config_h.constellation) ||
          tps.last_fields["rate"] != int'(env.config_h.rate)) begin
        env.fail($sformatf("TPS gives constellation %0d rate %0d", tps.last_fields["constellation"],
                           tps.last_fields["rate"]));
      end
      env.firmware.program_from_tps(tps);
      $display("%s: TX_CFG programmed from TPS at symbol %.1f", name, tps_symbol);
      while (env.symbols_now() < tps_symbol + PACKET_SYMBOLS && env.scoreboard.delivered == 0) begin
        repeat (env.symbol_clocks() / 8) @(posedge env.pins.clk);
        env.poll_state(state, lock);
      end
      if (env.scoreboard.delivered > 0) packet_symbol = env.symbols_now();
      env.wait_packets(MIN_PACKETS, PACKET_SYMBOLS, done);
    end else begin
      env.fail("no TPS frame with good parity");
    end
    tps.stop = 1'b1;
    $display("%s: %s", name, tps.summary());
    $display("METRIC %s tps_programmed %.1f first_packet %.1f symbols after reset", name,
             tps_symbol, packet_symbol);
    if (tps.errors != 0) env.fail($sformatf("%0d TPS check failures", tps.errors));
    env.finish(MIN_PACKETS);
  endtask
endclass
