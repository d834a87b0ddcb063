// =============================================================================
// tb.sv : measurement testbench, estimates in, status and bank reads out
// =============================================================================

module tb;

  import cdm_pkg::*;

  localparam int unsigned MAX_BEATS = 131072;
  localparam int unsigned WATCHDOG = 6_000_000;
  localparam int unsigned SETTLE = 300;
  localparam int unsigned BUSY_READS = 4;
  localparam int unsigned EXTRA_WORDS = 5;
  localparam int unsigned FIELDS = 25;
  localparam int unsigned FILL_READ_DELAY = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  always #1 clk = ~clk;

  string                        outdir;
  int                           errors = 0;
  int                           monitor_errors = 0;
  logic         [         71:0] beats                [MAX_BEATS];
  logic         [         31:0] taps                 [     4096];
  int                           eq_file;
  int                           status_file;
  int                           class_file;
  int                           read_file;
  int                           capture_file;
  int                           capture_requests = 0;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                         est_valid = 1'b0;
  est_beat_t                    est;
  desc_t                        est_desc;
  logic                         ir_valid = 1'b0;
  ir_beat_t                     ir;
  frame_ref_t                   frame_ref;
  logic         [          3:0] avg_log2;
  logic         [          3:0] carrier_log2;
  logic                         decision_corr;
  logic signed  [         15:0] corr_qpsk;
  logic signed  [         15:0] corr_16qam;
  logic signed  [         15:0] corr_64qam;
  set_words_t                   noise_db;
  set_words_t                   noise_scale;
  logic                         carrier_arm = 1'b0;
  logic                         capture_start = 1'b0;
  logic         [          1:0] capture_kind;
  logic         [          7:0] capture_stride;
  logic         [CARRIER_W-1:0] capture_first;
  cfg_req_t                     cfg_req;
  cfg_rsp_t                     cfg_rsp;
  logic                         eq_valid;
  eq_beat_t                     eq;
  desc_t                        eq_desc;
  logic                         tps_valid;
  tps_beat_t                    tps;
  desc_t                        tps_desc;
  meas_status_t                 status;

  cdm_eqm u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_flush                (flush),
      .i_est_valid            (est_valid),
      .i_est                  (est),
      .i_est_desc             (est_desc),
      .i_ir_valid             (ir_valid),
      .i_ir                   (ir),
      .i_ir_desc              ('0),
      .i_frame_ref            (frame_ref),
      .i_mer_avg_log2         (avg_log2),
      .i_mer_carrier_log2     (carrier_log2),
      .i_mer_decision_corr    (decision_corr),
      .i_mer_corr_qpsk        (corr_qpsk),
      .i_mer_corr_16qam       (corr_16qam),
      .i_mer_corr_64qam       (corr_64qam),
      .i_est_noise_db         (noise_db),
      .i_est_noise_scale      (noise_scale),
      .i_carrier_arm          (carrier_arm),
      .i_capture_start        (capture_start),
      .i_capture_kind         (capture_kind),
      .i_capture_stride       (capture_stride),
      .i_capture_start_carrier(capture_first),
      .i_cfg_req              (cfg_req),
      .o_cfg_rsp              (cfg_rsp),
      .o_eq_valid             (eq_valid),
      .o_eq                   (eq),
      .o_eq_desc              (eq_desc),
      .o_tps_valid            (tps_valid),
      .o_tps                  (tps),
      .o_tps_desc             (tps_desc),
      .o_status               (status)
  );

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int carrier_pulses = 0;
  int capture_pulses = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && eq_valid) begin
      $fwrite(eq_file, "Q %0d %0d %0d %0d %0d %0d %0d %0d\n", eq_desc.seq, eq.first, eq.last,
              int'(eq.z.re), int'(eq.z.im), eq_desc.sym_idx, eq_desc.frame_sync, eq.csi);
    end
    // Class sums of the symbol and of the window as they are taken
    if (rst_n && u_dut.u_mer.u_class.i_symbol_end) begin
      for (int index = 0; index < cdm_eqm_pkg::CLASSES; index++) begin
        $fwrite(class_file, "A %0d %0d %0d\n", index,
                {u_dut.u_mer.u_class.signal_hi_r[index], u_dut.u_mer.u_class.signal_lo_r[index]},
                {u_dut.u_mer.u_class.error_hi_r[index], u_dut.u_mer.u_class.error_lo_r[index]});
      end
    end
    if (rst_n && u_dut.u_mer.u_class.window_end_r[0]) begin
      for (int index = 0; index < cdm_eqm_pkg::CLASSES; index++) begin
        $fwrite(class_file, "W %0d %0d %0d\n", index,
                u_dut.u_mer.u_class.window_signal_wide[index],
                u_dut.u_mer.u_class.window_error_wide[index]);
      end
    end
    if (rst_n && status.carrier_pulse) begin
      carrier_pulses <= carrier_pulses + 1;
    end
    if (rst_n && status.capture_pulse) begin
      capture_pulses <= capture_pulses + 1;
      $fwrite(capture_file, "K %0d %0d\n", cycle, capture_requests);
    end
    if (rst_n && cfg_rsp.ready && !cfg_req.valid) begin
      $error("bank answered without a request");
      monitor_errors <= monitor_errors + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank reads
  // ---------------------------------------------------------------------------
  task automatic bank_read(input table_e table_id, input int addr, input string tag);
    int waited;
    if (table_id == TABLE_CAPTURE) begin
      capture_requests++;
    end
    cfg_req.valid    <= 1'b1;
    cfg_req.write    <= 1'b0;
    cfg_req.table_id <= table_id;
    cfg_req.addr     <= TABLE_ADDR_W'(addr);
    cfg_req.wdata    <= '0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!cfg_rsp.ready && waited < 100);
    if (!cfg_rsp.ready || waited > BANK_WAIT_MAX) begin
      $error("%s word %0d answered after %0d clocks", tag, addr, waited);
      errors++;
    end
    $fwrite(read_file, "%s %0d %0d %0d\n", tag, addr, cfg_rsp.rdata, waited);
    cfg_req.valid <= 1'b0;
    @(posedge clk);
  endtask

  // A write is answered and changes nothing
  task automatic bank_write(input table_e table_id, input int addr);
    int waited;
    cfg_req.valid    <= 1'b1;
    cfg_req.write    <= 1'b1;
    cfg_req.table_id <= table_id;
    cfg_req.addr     <= TABLE_ADDR_W'(addr);
    cfg_req.wdata    <= 32'h1234_5678;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!cfg_rsp.ready && waited < 100);
    if (!cfg_rsp.ready || waited > BANK_WAIT_MAX) begin
      $error("write to table %0d answered after %0d clocks", table_id, waited);
      errors++;
    end
    cfg_req.valid <= 1'b0;
    cfg_req.write <= 1'b0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int symbol_file;
  int config_file;
  int fields[FIELDS];
  int at = 0;
  int symbols = 0;
  int count;
  int value_avg;

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    $readmemh({outdir, "/beats.hex"}, beats);
    $readmemh({outdir, "/ir.hex"}, taps);
    symbol_file = $fopen({outdir, "/symbols.txt"}, "r");
    config_file = $fopen({outdir, "/config.txt"}, "r");
    if (symbol_file == 0 || config_file == 0) begin
      $fatal(1, "cannot read the stimulus");
    end
    if ($fscanf(config_file, "%d", value_avg) != 1) begin
      $fatal(1, "cannot parse config.txt");
    end
    avg_log2 = 4'(value_avg);
    for (int set = 0; set < 4; set++) begin
      int db;
      int scale;
      if ($fscanf(config_file, "%d %d", db, scale) != 2) begin
        $fatal(1, "cannot parse the estimate noise correction in config.txt");
      end
      noise_db[set]    = 16'(db);
      noise_scale[set] = 16'(scale);
    end
    decision_corr  = 1'b1;
    corr_qpsk      = '0;
    corr_16qam     = '0;
    corr_64qam     = '0;
    carrier_log2   = '0;
    capture_kind   = '0;
    capture_stride = 8'd1;
    capture_first  = '0;
    frame_ref      = '0;
    cfg_req        = '0;
    ir             = '0;
    eq_file        = $fopen({outdir, "/eq.txt"}, "w");
    status_file    = $fopen({outdir, "/status.txt"}, "w");
    class_file     = $fopen({outdir, "/classes.txt"}, "w");
    read_file      = $fopen({outdir, "/reads.txt"}, "w");
    capture_file   = $fopen({outdir, "/capture.txt"}, "w");

    est            = '0;
    est_desc       = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    forever begin
      int got;
      got = 0;
      for (int field = 0; field < FIELDS; field++) begin
        if ($fscanf(symbol_file, "%d", fields[field]) == 1) begin
          got++;
        end
      end
      if (got == 0) begin
        break;
      end
      if (got != FIELDS) begin
        $fatal(1, "unparsed line in symbols.txt");
      end
      symbols++;
      count = fields[1];

      // results of the symbol before have been read, so its settings may go
      decision_corr <= fields[19][0];
      corr_qpsk     <= 16'(fields[20]);
      corr_16qam    <= 16'(fields[21]);
      corr_64qam    <= 16'(fields[22]);

      if (fields[18] != 0) begin
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        @(posedge clk);
      end

      // impulse response ahead of the symbol, capture armed before it
      if (fields[10] >= 0) begin
        capture_kind   <= 2'(fields[10]);
        capture_stride <= 8'(fields[11]);
        capture_first  <= CARRIER_W'(fields[12]);
        capture_start  <= 1'b1;
        @(posedge clk);
        capture_start <= 1'b0;
        @(posedge clk);
      end
      for (int tap = 0; tap < fields[16]; tap++) begin
        ir_valid   <= 1'b1;
        ir.first   <= (tap == 0);
        ir.last    <= (tap == fields[16] - 1);
        ir.tap     <= IR_ADDR_W'(tap);
        ir.data.re <= taps[tap][31:16];
        ir.data.im <= taps[tap][15:0];
        @(posedge clk);
        if (tap == fields[16] - 1) begin
          $fwrite(capture_file, "T %0d %0d %0d\n", fields[2], cycle, capture_requests);
        end
        ir_valid <= 1'b0;
        @(posedge clk);
      end
      if (fields[8] != 0) begin
        carrier_log2 <= 4'(fields[9]);
        carrier_arm  <= 1'b1;
        @(posedge clk);
        carrier_arm <= 1'b0;
      end
      frame_ref.valid <= fields[5][0];
      frame_ref.seq   <= SEQ_W'(fields[6]);
      frame_ref.idx   <= SYM_IDX_W'(fields[7]);

      for (int carrier = 0; carrier < count; carrier++) begin
        logic [71:0] word;
        word = beats[at+carrier];
        est_valid               <= 1'b1;
        est.first               <= (carrier == 0);
        est.last                <= (carrier == count - 1);
        est.carrier             <= CARRIER_W'(carrier);
        est.cell_type           <= cell_e'(word[65:64]);
        est.y.re                <= word[63:48];
        est.y.im                <= word[47:32];
        est.h.re                <= word[31:16];
        est.h.im                <= word[15:0];
        est.interp_set          <= 2'(fields[24]);
        est_desc                <= '0;
        est_desc.mode           <= mode_e'(fields[0]);
        est_desc.guard          <= GUARD_1_8;
        est_desc.constellation  <= const_e'(fields[4]);
        est_desc.rate           <= RATE_2_3;
        est_desc.seq            <= SEQ_W'(fields[2]);
        est_desc.sym_idx        <= SYM_IDX_W'(fields[2] % 4);
        est_desc.pilot_phase_ok <= 1'b1;
        est_desc.est_valid      <= fields[3][0];
        est_desc.seq_break      <= fields[17][0];
        @(posedge clk);
        est_valid <= 1'b0;
        if (carrier == count - 1) begin
          $fwrite(capture_file, "L %0d %0d %0d\n", fields[2], cycle, capture_requests);
        end
        // the capture buffer is read while it is filled, after the last z
        if (fields[23] != 0 && carrier == count - 1) begin
          fork
            begin
              repeat (FILL_READ_DELAY) @(posedge clk);
              for (int word_index = 0; word_index < fields[23]; word_index++) begin
                bank_read(TABLE_CAPTURE, word_index, "F");
              end
            end
          join_none
        end
        // the bank is read while the measurement runs
        if (fields[13] != 0 && carrier == count / 2) begin
          fork
            for (int word_index = 0; word_index < BUSY_READS; word_index++) begin
              bank_read(TABLE_CARRIER_MER, word_index, "B");
            end
          join_none
        end
        repeat (CARRIER_SLOT - 1) @(posedge clk);
      end
      at += count;

      repeat (SETTLE) @(posedge clk);
      $fwrite(status_file, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", fields[2],
              status.symbol_valid, int'($signed(status.symbol_db)), status.average_valid,
              int'($signed(status.average_db)), status.signal_sum, status.error_sum,
              status.noise_var, status.carrier_busy, status.carrier_done, status.capture_busy,
              carrier_pulses * 1000 + capture_pulses);

      if (fields[14] != 0) begin
        bank_write(TABLE_CARRIER_MER, 1);
        for (int word_index = 0; word_index < count + EXTRA_WORDS; word_index++) begin
          bank_read(TABLE_CARRIER_MER, word_index, "C");
        end
      end
      if (fields[15] != 0) begin
        wait (!status.capture_busy);
        bank_write(TABLE_CAPTURE, 1);
        for (int word_index = 0; word_index < 4096 + EXTRA_WORDS; word_index++) begin
          bank_read(TABLE_CAPTURE, word_index, "P");
        end
      end
      $fwrite(read_file, "E %0d 0 0 0\n", fields[2]);
    end

    repeat (200) @(posedge clk);
    $fclose(eq_file);
    $fclose(status_file);
    $fclose(class_file);
    $fclose(read_file);
    $fclose(capture_file);
    $display("symbols %0d", symbols);
    if (symbols == 0) begin
      $error("no symbol read");
      errors++;
    end
    if (errors == 0 && monitor_errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
