// =============================================================================
// test.svh : self-check of the soft-metric soft_check and scoreboard
// =============================================================================

// The sink checks run on the free interfaces, which this test drives in
// place of the DUT.
class tb_checkers extends cdm_top_test;
  cdm_tables tables;
  int        errors = 0;

  function new();
    super.new("tb_checkers");
  endfunction

  function automatic void expect_equal(string what, int seen, int expected);
    if (seen != expected) begin
      $error("%s: %0d, expected %0d", what, seen, expected);
      errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Recursion on hand-worked cells
  // ---------------------------------------------------------------------------
  task automatic check_metrics();
    int metrics[6];
    int expected_64qam[6] = '{15, -12, -4, 4, 4, 4};

    // QPSK point (+1, -1), unit CSI and twice it
    cdm_soft_checker::cell_metrics(16'sd2896, -16'sd2896, 64, CONST_QPSK, metrics);
    expect_equal("QPSK y0", metrics[0], 4);
    expect_equal("QPSK y1", metrics[1], -4);
    cdm_soft_checker::cell_metrics(16'sd2896, -16'sd2896, 128, CONST_QPSK, metrics);
    expect_equal("QPSK y0 at CSI 128", metrics[0], 8);

    // 64-QAM point (5, -3): D = 5, -1, 1 and -3, 1, 1
    cdm_soft_checker::cell_metrics(16'sd3160, -16'sd1896, 64, CONST_64QAM, metrics);
    foreach (expected_64qam[i])
      expect_equal($sformatf("64-QAM y%0d", i), metrics[i], expected_64qam[i]);
  endtask

  // ---------------------------------------------------------------------------
  // Deinterleaving and depuncturing against the transmitter
  // ---------------------------------------------------------------------------
  // QPSK cells give soft values of exactly +4 or -4, so the pairs follow from
  // the coded bits alone and test only the bit positions.
  task automatic check_mapping(mode_e mode, rate_e rate, int unsigned symbols,
                               int unsigned plant_at);
    cdm_tx_config    config_h = new(tables);
    cdm_ofdm_tx      tx;
    cdm_soft_checker soft_check = new(tables);
    real             cell_re                        [];
    real             cell_im                        [];
    cell_e           types                          [];
    eq_beat_t        beat;
    desc_t           desc;
    pair_beat_t      pair;
    int unsigned     period = puncture_period(rate);
    int unsigned     position;
    int unsigned     count;
    int unsigned     sent = 0;
    int unsigned     data_cells;

    config_h.mode = mode;
    config_h.rate = rate;
    tx = new(config_h);
    soft_check.quiet = 1'b1;
    for (int unsigned s = 0; s < symbols; s++) begin
      tx.build_symbol(cell_re, cell_im, types);
      desc = '0;
      desc.mode = mode;
      desc.constellation = CONST_QPSK;
      desc.rate = rate;
      desc.sym_idx = SYM_IDX_W'(s);
      desc.seq = SEQ_W'(s);
      data_cells = 0;
      foreach (types[k]) data_cells += (types[k] == CELL_DATA);
      count = 0;
      foreach (types[k]) begin
        if (types[k] != CELL_DATA) continue;
        beat = '0;
        beat.first = (count == 0);
        beat.last = (count == data_cells - 1);
        beat.z.re = sample_t'($rtoi($floor(cell_re[k] * CELL_UNIT + 0.5)));
        beat.z.im = sample_t'($rtoi($floor(cell_im[k] * CELL_UNIT + 0.5)));
        beat.csi = CSI_W'(CSI_UNIT);
        soft_check.eq_beat(beat, desc);
        count++;
      end

      position = 0;
      for (int unsigned step = 0; position < tx.last_serial.size(); step++) begin
        pair = '0;
        pair.restart = (s == 0 && step == 0);
        if (puncture_x(rate, step % period)) begin
          pair.soft_x = tx.last_serial[position] ? 5'sd4 : -5'sd4;
          position++;
        end else begin
          pair.erase_x = 1'b1;
        end
        if (puncture_y(rate, step % period)) begin
          pair.soft_y = tx.last_serial[position] ? 5'sd4 : -5'sd4;
          position++;
        end else begin
          pair.erase_y = 1'b1;
        end
        if (sent == plant_at) pair.soft_x = pair.soft_x + 5'sd2;
        soft_check.pair_beat(pair);
        sent++;
      end
    end
    $display("mapping %s rate %s: %s", mode_name(mode), rate_name(rate), soft_check.summary());
    expect_equal("pairs checked", int'(soft_check.pairs_checked), int'(sent));
    expect_equal("mismatches", soft_check.mismatches, (plant_at < sent) ? 1 : 0);
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  task automatic check_scoreboard();
    cdm_tx_config  config_h = new(tables);
    cdm_ofdm_tx    tx = new(config_h);
    cdm_scoreboard scoreboard = new(tx);
    real           cell_re                [];
    real           cell_im                [];
    cell_e         types                  [];
    packet_t       packet;

    while (tx.packets.size() < 40) tx.build_symbol(cell_re, cell_im, types);
    scoreboard.quiet = 1'b1;

    for (int i = 3; i < 10; i++) scoreboard.receive(tx.packets[i], 1'b0);
    expect_equal("errors on clean packets", scoreboard.errors, 0);

    // Lost packet, corrupted unflagged packet, corrupted flagged packet
    scoreboard.receive(tx.packets[11], 1'b0);
    expect_equal("errors after a lost packet", scoreboard.errors, 1);
    packet = tx.packets[12];
    packet[100] = ~packet[100];
    scoreboard.receive(packet, 1'b0);
    expect_equal("errors after a wrong packet", scoreboard.errors, 2);
    packet = tx.packets[13];
    packet[200] = ~packet[200];
    scoreboard.receive(packet, 1'b1);
    expect_equal("errors after a flagged packet", scoreboard.errors, 2);
    scoreboard.receive(tx.packets[14], 1'b0);
    expect_equal("errors after the flagged packet's successor", scoreboard.errors, 2);

    // A gap is allowed once, a repeat never
    scoreboard.allow_gap();
    scoreboard.receive(tx.packets[30], 1'b0);
    scoreboard.receive(tx.packets[31], 1'b0);
    expect_equal("errors after a gap", scoreboard.errors, 2);
    scoreboard.allow_gap();
    scoreboard.receive(tx.packets[31], 1'b0);
    expect_equal("errors after a repeat", scoreboard.errors, 3);
    $display("scoreboard: %s", scoreboard.summary());
  endtask

  // ---------------------------------------------------------------------------
  // Decoded-bit alignment
  // ---------------------------------------------------------------------------
  // The stream starts 1000 bits into symbol 2 after 300 garbage bits, and
  // one bit is flipped later on.
  task automatic check_bits();
    cdm_tx_config   config_h = new(tables);
    cdm_ofdm_tx     tx = new(config_h);
    cdm_bit_checker bits = new(tx);
    real            cell_re                [];
    real            cell_im                [];
    cell_e          types                  [];
    bit_beat_t      beat;
    int unsigned    start;
    cdm_rng         rng = new(3);

    repeat (6) tx.build_symbol(cell_re, cell_im, types);
    for (int i = 0; i < 300; i++) begin
      beat.restart   = (i == 0);
      beat.bit_value = rng.below(2) != 0;
      bits.dec_beat(beat);
    end
    start = 2 * config_h.info_bits_per_symbol() + 1000;
    for (int unsigned i = start; i < tx.info_history.size(); i++) begin
      beat.restart   = 1'b0;
      beat.bit_value = tx.info_history[i] ^ (i == start + 3000);
      bits.dec_beat(beat);
    end
    $display("bits: %s", bits.summary());
    expect_equal("alignments", bits.alignments, 1);
    expect_equal("bit errors", int'(bits.bit_errors), 1);
    if (bits.bits_checked < 4000) begin
      $error("bit checker checked only %0d bits", bits.bits_checked);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sink protocol checks
  // ---------------------------------------------------------------------------
  // Six packets, the fourth with a payload byte changed while tready is low and the
  // sixth cut short by an early tlast.
  task automatic check_sink();
    cdm_tx_config  config_h = new(tables);
    cdm_ofdm_tx    tx = new(config_h);
    cdm_scoreboard scoreboard = new(tx);
    cdm_ts_sink    sink = new(free_ts, free_pins, scoreboard, 9);
    real           cell_re                             [];
    real           cell_im                             [];
    cell_e         types                               [];
    int unsigned   length;
    bit            planted;

    while (tx.packets.size() < 8) tx.build_symbol(cell_re, cell_im, types);
    scoreboard.quiet = 1'b1;
    sink.quiet = 1'b1;
    free_pins.rst_n = 1'b1;
    free_ts.tvalid = 1'b0;
    fork
      sink.drive();
      sink.monitor();
    join_none

    for (int p = 0; p < 6; p++) begin
      length  = (p == 5) ? 100 : PACKET_BYTES;
      planted = 1'b0;
      for (int b = 0; b < length; b++) begin
        @(negedge free_ts.clk);
        free_ts.tvalid = 1'b1;
        free_ts.tdata  = packet_byte(tx.packets[p], b);
        free_ts.tlast  = (b == length - 1);
        free_ts.tuser  = {1'b0, b == 0};
        forever begin
          @(posedge free_ts.clk);
          if (free_ts.tready) break;
          @(negedge free_ts.clk);
          if (p == 3 && b >= 10 && !planted) begin
            free_ts.tdata = ~free_ts.tdata;
            planted  = 1'b1;
          end
        end
      end
    end
    @(negedge free_ts.clk);
    free_ts.tvalid = 1'b0;
    repeat (4) @(posedge free_ts.clk);
    $display("sink: %0d errors, %s", sink.errors, scoreboard.summary());
    expect_equal("packets taken", sink.packets_taken, 5);
    if (sink.errors < 2) begin
      $error("sink missed a planted fault (%0d errors)", sink.errors);
      errors++;
    end
    expect_equal("scoreboard errors", scoreboard.errors, 1);
  endtask

  task body();
    tables = new(TABLES_DIR);
    errors += tables.check();
    check_metrics();
    check_mapping(MODE_2K, RATE_2_3, 4, 32'hFFFF_FFFF);
    check_mapping(MODE_2K, RATE_7_8, 3, 32'hFFFF_FFFF);
    check_mapping(MODE_8K, RATE_3_4, 2, 32'hFFFF_FFFF);
    check_mapping(MODE_2K, RATE_1_2, 3, 2000);
    check_scoreboard();
    check_sink();
    check_bits();
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
  endtask
endclass
