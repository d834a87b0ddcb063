// =============================================================================
// tb.sv : FFT and channel estimator on the impulse-response path
// =============================================================================

module tb;

  import cdm_pkg::*;

  localparam int unsigned SAMPLES_MAX = 16 * NU_8K;
  localparam int unsigned TABLE_SIZE = 2048;
  localparam int unsigned DRAIN = 2000;
  localparam int unsigned WATCHDOG = 12_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------
  string         outdir;
  int            mode_8k;
  int            symbols;
  int            guard_len;
  int            seed;
  int            cp_count;
  int            tps_count;
  logic   [31:0] samples      [SAMPLES_MAX];
  logic   [15:0] cp_list      [        256];
  logic   [15:0] tps_list     [        256];
  logic   [31:0] table_words  [ TABLE_SIZE];
  int            errors = 0;
  longint        cycle = 0;
  int            log_file = 0;

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Devices
  // ---------------------------------------------------------------------------
  logic          win_valid = 1'b0;
  win_beat_t     win;
  desc_t         win_desc;
  pos_rd_req_t   fft_pos_req;
  pos_rd_data_t  fft_pos_data;
  logic          bin_valid;
  bin_beat_t     bin;
  desc_t         bin_desc;
  logic          ir_req_valid;
  ir_req_beat_t  ir_req;
  desc_t         ir_req_desc;
  logic          ir_valid;
  ir_beat_t      ir;
  desc_t         ir_desc;
  fft_status_t   fft_status;
  logic          inject_valid = 1'b0;
  ir_req_beat_t  inject_req;
  logic          cell_valid;
  cell_beat_t    rot_cell;
  cfg_req_t      cfg_req;
  cfg_rsp_t      cfg_rsp;
  pos_rd_req_t   cp_req;
  pos_rd_data_t  cp_data;
  pos_rd_req_t   tps_req;
  pos_rd_data_t  tps_data;
  logic          est_valid;
  est_beat_t     est;
  desc_t         est_desc;
  chest_status_t chest_status;

  cdm_fft u_fft (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_win_valid   (win_valid),
      .i_win         (win),
      .i_win_desc    (win_desc),
      .i_int_search  (1'b0),
      .o_pos_req     (fft_pos_req),
      .i_pos_data    (fft_pos_data),
      .i_ir_req_valid(ir_req_valid || inject_valid),
      .i_ir_req      (inject_valid ? inject_req : ir_req),
      .i_ir_req_desc (ir_req_desc),
      .o_bin_valid   (bin_valid),
      .o_bin         (bin),
      .o_bin_desc    (bin_desc),
      .o_ir_valid    (ir_valid),
      .o_ir          (ir),
      .o_ir_desc     (ir_desc),
      .o_status      (fft_status)
  );

  // The carrier pass goes straight to the estimator, so the window shift is 0
  assign cell_valid   = bin_valid && (bin.pass == PASS_CARRIER);
  assign rot_cell.first   = bin.first;
  assign rot_cell.last    = bin.last;
  assign rot_cell.carrier = CARRIER_W'(bin.carrier);
  assign rot_cell.data    = bin.data;
  assign rot_cell.common_phase = '0;

  cdm_chest u_chest (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_cell_valid  (cell_valid),
      .i_cell        (rot_cell),
      .i_cell_desc   (bin_desc),
      .i_pilot_seed  (PILOT_SEED_W'(seed)),
      .i_interp_set  (2'd0),
      .i_interp_force(1'b0),
      .i_interp_thr0 (13'd0),
      .i_interp_thr1 (13'd0),
      .i_interp_thr2 (13'd0),
      .i_extent      ('0),
      .i_phase_run   (4'd4),
      .i_cfg_req     (cfg_req),
      .o_cfg_rsp     (cfg_rsp),
      .o_pos_cp_req  (cp_req),
      .i_pos_cp_data (cp_data),
      .o_pos_tps_req (tps_req),
      .i_pos_tps_data(tps_data),
      .o_est_valid   (est_valid),
      .o_est         (est),
      .o_est_desc    (est_desc),
      .o_ir_req_valid(ir_req_valid),
      .o_ir_req      (ir_req),
      .o_ir_req_desc (ir_req_desc),
      .o_status      (chest_status)
  );

  // ---------------------------------------------------------------------------
  // Position lists, data one clock after the request
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    fft_pos_data <= (int'(fft_pos_req.index) < cp_count) ? CARRIER_W'(cp_list[fft_pos_req.index]) : '0;
    cp_data <= (int'(cp_req.index) < cp_count) ? CARRIER_W'(cp_list[cp_req.index]) : '0;
    tps_data <= (int'(tps_req.index) < tps_count) ? CARRIER_W'(tps_list[tps_req.index]) : '0;
  end

  // ---------------------------------------------------------------------------
  // Event log
  // ---------------------------------------------------------------------------
  // Every line holds a keyword, the descriptor's seq and the clock
  logic   in_carrier_pass = 1'b0;
  logic   in_read_back = 1'b0;
  logic   in_transform = 1'b0;
  longint last_tap_cycle = -10;
  int     expect_tap = 0;
  desc_t  read_desc;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !flush && log_file != 0) begin
      if (win_valid && int'(u_fft.fill_count_r) == ((mode_8k != 0) ? NU_8K : NU_2K) - 1) begin
        $fwrite(log_file, "W %0d %0d\n", win_desc.seq, cycle);
      end
      if (bin_valid && bin.pass == PASS_PILOT && bin.first) begin
        $fwrite(log_file, "P %0d %0d\n", bin_desc.seq, cycle);
      end
      if (cell_valid) begin
        $fwrite(log_file, "B %0d %0d %0d %0d\n", bin_desc.seq, int'(bin.carrier), int'(bin.data.re),
                int'(bin.data.im));
        if (bin.first) begin
          $fwrite(log_file, "C %0d %0d\n", bin_desc.seq, cycle);
          in_carrier_pass <= 1'b1;
        end
        if (bin.last) begin
          $fwrite(log_file, "E %0d %0d\n", bin_desc.seq, cycle);
          in_carrier_pass <= 1'b0;
        end
      end
      if (ir_req_valid) begin
        $fwrite(log_file, "R %0d %0d %0d %0d %0d\n", ir_req_desc.seq, cycle, int'(ir_req.addr),
                int'(ir_req.data.re), int'(ir_req.data.im));
        if (in_read_back || in_transform) begin
          fail("request beat while the memory is transformed or read");
        end
      end
      if (u_fft.ir_start) begin
        $fwrite(log_file, "S %0d %0d\n", u_fft.u_ir.desc_r.seq, cycle);
        in_transform <= 1'b1;
      end
      if (u_fft.engine_done && u_fft.ir_transform) begin
        $fwrite(log_file, "F %0d %0d\n", u_fft.u_ir.desc_r.seq, cycle);
        in_transform <= 1'b0;
      end
      if (ir_valid) begin
        $fwrite(log_file, "I %0d %0d %0d %0d %0d\n", ir_desc.seq, cycle, int'(ir.tap),
                int'(ir.data.re), int'(ir.data.im));
        if (ir.first) begin
          read_desc = ir_desc;
          in_read_back <= 1'b1;
          expect_tap = 0;
        end else if (ir_desc != read_desc) begin
          fail("impulse-response descriptor changed during a read-back");
        end
        if (int'(ir.tap) != expect_tap) begin
          fail($sformatf("tap %0d where %0d was due", ir.tap, expect_tap));
        end
        if (ir.last != (expect_tap == ((mode_8k != 0) ? NU_8K / 2 : NU_2K / 2) - 1)) begin
          fail($sformatf("last flag wrong on tap %0d", ir.tap));
        end
        if (!ir.first && cycle - last_tap_cycle != 2) begin
          fail($sformatf("taps %0d clocks apart", cycle - last_tap_cycle));
        end
        if (!in_carrier_pass) begin
          fail($sformatf("tap %0d outside a carrier pass", ir.tap));
        end
        if (ir.last) begin
          in_read_back <= 1'b0;
        end
        expect_tap = expect_tap + 1;
        last_tap_cycle <= cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient table over the configuration bus
  // ---------------------------------------------------------------------------
  task automatic load_table();
    for (int addr = 0; addr < TABLE_SIZE; addr++) begin
      int waited = 0;
      cfg_req.valid    <= 1'b1;
      cfg_req.write    <= 1'b1;
      cfg_req.table_id <= TABLE_INTERP;
      cfg_req.addr     <= TABLE_ADDR_W'(addr);
      cfg_req.wdata    <= table_words[addr];
      do begin
        @(posedge clk);
        waited++;
      end while (!cfg_rsp.ready && waited <= BANK_WAIT_MAX);
      if (!cfg_rsp.ready) begin
        fail($sformatf("table write %0d not answered", addr));
      end
      cfg_req.valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Window driver, one sample per 32 clocks and a guard of Nu/32 samples
  // ---------------------------------------------------------------------------
  task automatic send_windows();
    automatic int nu = (mode_8k != 0) ? NU_8K : NU_2K;
    for (int symbol = 0; symbol < symbols; symbol++) begin
      for (int sample = 0; sample < nu; sample ++) begin
        win_valid              <= 1'b1;
        win.first              <= (sample == 0);
        win.data               <= cplx_t'(samples[symbol*nu+sample]);
        win_desc               <= '0;
        win_desc.mode          <= mode_e'(mode_8k);
        win_desc.guard         <= GUARD_1_32;
        win_desc.constellation <= CONST_64QAM;
        win_desc.rate          <= RATE_2_3;
        win_desc.sym_idx       <= SYM_IDX_W'((symbol + 1) % 4);
        win_desc.seq           <= SEQ_W'(symbol + 1);
        win_desc.seq_break     <= (symbol == 0);
        @(posedge clk);
        win_valid <= 1'b0;
        repeat (BB_SLOT - 1) @(posedge clk);
      end
      repeat (guard_len * BB_SLOT) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // A three-beat request while the memory is still being cleared
  // ---------------------------------------------------------------------------
  task automatic inject_request();
    for (int beat = 0; beat < 3; beat++) begin
      inject_valid       <= 1'b1;
      inject_req         <= '0;
      inject_req.first   <= (beat == 0);
      inject_req.last    <= (beat == 2);
      inject_req.addr    <= IR_ADDR_W'(beat);
      inject_req.data.re <= 16'sd1000;
      @(posedge clk);
      inject_valid <= 1'b0;
      repeat (CARRIER_SLOT - 1) @(posedge clk);
    end
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int config_file;
    static int scenario = 0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    config_file = $fopen({outdir, "/config.txt"}, "r");
    if (config_file == 0) begin
      $fatal(1, "cannot read config.txt");
    end
    $readmemh({outdir, "/interp.hex"}, table_words);
    cfg_req  = '0;
    win      = '0;
    win_desc = '0;
    seed     = 0;
    mode_8k  = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    load_table();

    while ($fscanf(
        config_file, "%d %d %d %d %d %d", mode_8k, symbols, guard_len, seed, cp_count, tps_count
    ) == 6) begin
      automatic int nu = (mode_8k != 0) ? NU_8K : NU_2K;
      $readmemh($sformatf("%s/samples_%0d.hex", outdir, scenario), samples, 0, symbols * nu - 1);
      $readmemh($sformatf("%s/cp_%0d.hex", outdir, scenario), cp_list, 0, cp_count - 1);
      $readmemh($sformatf("%s/tps_%0d.hex", outdir, scenario), tps_list, 0, tps_count - 1);
      log_file = $fopen($sformatf("%s/log_%0d.txt", outdir, scenario), "w");
      send_windows();

      // the last symbol's carrier pass ends well inside one more symbol period
      repeat ((nu + guard_len) * BB_SLOT) @(posedge clk);
      repeat (DRAIN) @(posedge clk);
      $fclose(log_file);
      log_file = 0;
      if (fft_status.overrun_count != 0) begin
        fail($sformatf("%0d symbols dropped", fft_status.overrun_count));
      end
      if (fft_status.ir_drop_count != 0) begin
        fail($sformatf("%0d impulse-response requests dropped", fft_status.ir_drop_count));
      end
      $display("scenario %0d done at clock %0d", scenario, cycle);

      flush <= 1'b1;
      repeat (2) @(posedge clk);
      flush <= 1'b0;
      repeat (8) @(posedge clk);
      inject_request();
      if (fft_status.ir_drop_count != 1) begin
        fail($sformatf("a request during the clear counted %0d times", fft_status.ir_drop_count));
      end
      flush <= 1'b1;
      repeat (2) @(posedge clk);
      flush <= 1'b0;
      if (fft_status.ir_drop_count != 0) begin
        fail("the drop count survived a flush");
      end
      repeat (1100) @(posedge clk);
      scenario++;
    end
    $fclose(config_file);
    if (scenario == 0) begin
      fail("no scenario in config.txt");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
