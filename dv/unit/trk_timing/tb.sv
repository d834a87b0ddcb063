// =============================================================================
// tb.sv : timing loop closed over synthetic impulse responses
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned SPACING = 2;
  localparam int unsigned MAX_SCENARIOS = 12;
  localparam int unsigned MAX_WINDOWS = 512;
  localparam int unsigned MAX_TAPS = 2 * MAX_SCENARIOS * 4096;
  localparam int unsigned TIMING_COUNT = 600;
  localparam int unsigned PROFILE_BEAT = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                         flush;
  logic                         bb_valid;
  logic                         timing_valid;
  logic                         int_valid;
  logic                         ir_valid;
  ir_beat_t                     ir;
  desc_t                        ir_desc;
  loop_cfg_t                    tim_cfg;
  logic        [           7:0] level;
  logic        [           3:0] max_step;
  logic        [           3:0] hold;
  logic                         win_valid;
  win_beat_t                    win;
  desc_t                        win_desc;
  logic                         cell_valid;
  cell_beat_t                   cell_out;
  desc_t                        cell_desc;
  mode_e                        nco_mode;
  logic signed [NCO_WORD_W-1:0] nco_word;
  logic                         nco_update;
  logic signed [SFO_WORD_W-1:0] sfo_word;
  logic                         sfo_update;
  extent_t                      extent;
  trk_status_t                  status;
  mode_e                        mode;
  guard_e                       guard;

  cdm_trk u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_bb_valid     (bb_valid),
      .i_bb_data      ('0),
      .i_timing_valid (timing_valid),
      .i_timing_count (BB_COUNT_W'(TIMING_COUNT)),
      .i_timing_mode  (mode),
      .i_timing_guard (guard),
      .i_frac_word    ('0),
      .i_int_valid    (int_valid),
      .i_int_word     ('0),
      .i_constellation(CONST_QPSK),
      .i_rate         (RATE_1_2),
      .i_bin_valid    (1'b0),
      .i_bin          ('0),
      .i_bin_desc     ('0),
      .i_ir_valid     (ir_valid),
      .i_ir           (ir),
      .i_ir_desc      (ir_desc),
      .i_car_cfg      ('0),
      .i_sam_cfg      ('0),
      .i_tim_cfg      (tim_cfg),
      .i_car_det      ('{acc_log2: 4'd0, window_log2: 4'd4}),
      .i_sam_det      ('{acc_log2: 4'd0, window_log2: 4'd4}),
      .i_dop_avg_log2 (4'd8),
      .i_tim_level    (level),
      .i_tim_max_step (max_step),
      .i_gain_step    (1'b0),
      .i_gain_ratio   ('0),
      .i_gain_inverse ('0),
      .i_tim_hold     (hold),
      .i_tim_forget   (8'd64),
      .o_win_valid    (win_valid),
      .o_win          (win),
      .o_win_desc     (win_desc),
      .o_cell_valid   (cell_valid),
      .o_cell         (cell_out),
      .o_cell_desc    (cell_desc),
      .o_nco_mode     (nco_mode),
      .o_nco_word     (nco_word),
      .o_nco_update   (nco_update),
      .o_sfo_word     (sfo_word),
      .o_sfo_update   (sfo_update),
      .o_extent       (extent),
      .o_status       (status)
  );

  // ---------------------------------------------------------------------------
  // Scenarios and taps
  // ---------------------------------------------------------------------------
  string outdir;
  int    scenario_count;
  int    int_window;
  int    first_profile;
  int    scenario_mode  [              MAX_SCENARIOS];
  int    scenario_guard [              MAX_SCENARIOS];
  int    scenario_length[              MAX_SCENARIOS];
  int    scenario_sets  [              MAX_SCENARIOS];
  int    scenario_base  [              MAX_SCENARIOS];
  int    channel_of     [MAX_SCENARIOS * MAX_WINDOWS];
  int    tap_re         [                   MAX_TAPS];
  int    tap_im         [                   MAX_TAPS];

  task automatic load();
    int file;
    int fields [12];
    int offset;
    int points;
    file = $fopen({outdir, "/scenarios.txt"}, "r");
    if (file == 0) $fatal(1, "tb: scenarios.txt missing");
    for (int index = 0; index < 12; index++) void'($fscanf(file, "%d", fields[index]));
    scenario_count = fields[0];
    int_window = fields[1];
    first_profile = fields[2];
    level = 8'(fields[3]);
    max_step = 4'(fields[4]);
    hold = 4'(fields[11]);
    tim_cfg = '{
        acq_kp: 4'(fields[5]),
        acq_ki: 4'(fields[6]),
        acq_kr: 4'hF,
        trk_kp: 4'(fields[7]),
        trk_ki: 4'(fields[8]),
        trk_kr: 4'hF,
        lock_thr: 16'(fields[9]),
        lock_count: 8'(fields[10])
    };
    offset = 0;
    for (int number = 0; number < scenario_count; number++) begin
      void'($fscanf(
          file,
          "%d %d %d %d",
          scenario_mode[number],
          scenario_guard[number],
          scenario_length[number],
          scenario_sets[number]
      ));
      if (scenario_length[number] > MAX_WINDOWS) $fatal(1, "tb: scenario too long");
      for (int window = 0; window < scenario_length[number]; window++) begin
        void'($fscanf(file, "%d", channel_of[number*MAX_WINDOWS+window]));
      end
      scenario_base[number] = offset;
      offset += scenario_sets[number] * ((scenario_mode[number] == 1) ? 4096 : 1024);
      if (offset > MAX_TAPS) $fatal(1, "tb: too many taps");
    end
    $fclose(file);
    file = $fopen({outdir, "/taps.txt"}, "r");
    if (file == 0) $fatal(1, "tb: taps.txt missing");
    for (int index = 0; index < offset; index++) begin
      if ($fscanf(file, "%d %d", tap_re[index], tap_im[index]) != 2)
        $fatal(1, "tb: short taps file");
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // Baseband strobes
  // ---------------------------------------------------------------------------
  logic run = 1'b0;

  initial begin
    bb_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (run) begin
        bb_valid <= 1'b1;
        @(posedge clk);
        bb_valid <= 1'b0;
        repeat (SPACING - 2) @(posedge clk);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window monitor and profile driver
  // ---------------------------------------------------------------------------
  // The profile made from the pilots of window s arrives during window s + 2
  // with the descriptor of window s, as the FFT delivers it.
  int                    result_file;
  int                    scenario;
  int                    window_count;
  int                    beat_count;
  logic [FFT_ADDR_W-1:0] window_shift  [MAX_WINDOWS];
  int                    profiles_sent;

  task automatic send_profile(input int source);
    int points;
    int base;
    points = (scenario_mode[scenario] == 1) ? 4096 : 1024;
    base   = scenario_base[scenario] + channel_of[scenario*MAX_WINDOWS+source] * points;
    ir_desc           <= '0;
    ir_desc.mode      <= mode;
    ir_desc.guard     <= guard;
    ir_desc.seq       <= SEQ_W'(source);
    ir_desc.win_shift <= window_shift[source];
    for (int tap = 0; tap < points; tap++) begin
      ir_valid   <= 1'b1;
      ir.first   <= tap == 0;
      ir.last    <= tap == points - 1;
      ir.tap     <= IR_ADDR_W'(tap);
      ir.data.re <= 16'(tap_re[base+tap]);
      ir.data.im <= 16'(tap_im[base+tap]);
      @(posedge clk);
      ir_valid <= 1'b0;
      @(posedge clk);
    end
    profiles_sent++;
  endtask

  initial begin
    ir_valid = 1'b0;
    ir       = '0;
    ir_desc  = '0;
    forever begin
      @(posedge clk);
      if (rst_n && !flush && win_valid) begin
        if (win.first) begin
          window_shift[window_count] = win_desc.win_shift;
          beat_count = 0;
          $fwrite(result_file, "%0d %0d %0d %0d %0d %0d %0d\n", scenario, window_count,
                  win_desc.win_shift, status.tim_lock, extent.valid, int'(extent.centre),
                  int'(extent.span));
          if (win_desc.win_shift != status.win_shift) begin
            $error("tb: window shift %0d against status %0d", win_desc.win_shift, status.win_shift);
          end
        end
        if (win.first) window_count++;
        beat_count++;
        // window_count - 1 is the window being cut
        if (beat_count == PROFILE_BEAT && window_count - 3 >= first_profile &&
            (window_count - 3) % 2 == 0) begin
          fork
            send_profile(window_count - 3);
          join_none
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int errors = 0;

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    load();
    result_file  = $fopen({outdir, "/result.txt"}, "w");
    flush        = 1'b0;
    timing_valid = 1'b0;
    int_valid    = 1'b0;
    mode         = MODE_2K;
    guard        = GUARD_1_4;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (scenario = 0; scenario < scenario_count; scenario++) begin
      run   <= 1'b0;
      flush <= 1'b1;
      window_count  = 0;
      profiles_sent = 0;
      mode  <= mode_e'(scenario_mode[scenario][0]);
      guard <= guard_e'(scenario_guard[scenario][1:0]);
      repeat (4) @(posedge clk);
      flush        <= 1'b0;
      timing_valid <= 1'b1;
      @(posedge clk);
      timing_valid <= 1'b0;
      run          <= 1'b1;
      wait (window_count == int_window + 1 && beat_count > 16);
      @(posedge clk);
      int_valid <= 1'b1;
      @(posedge clk);
      int_valid <= 1'b0;
      wait (window_count == scenario_length[scenario] + 1);
      @(posedge clk);
      run <= 1'b0;
      wait (!ir_valid);
      repeat (20) @(posedge clk);
    end

    $fclose(result_file);
    $display("tb: %0d scenarios", scenario_count);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (40_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
