// =============================================================================
// tb.sv : carrier and sampling loops closed over synthetic pilots
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned SPACING = 4;
  localparam int unsigned MAX_SYMBOLS = 256;
  localparam int unsigned MAX_PILOTS = 256;
  localparam int unsigned TIMING_COUNT = 600;
  localparam real PI = 3.14159265358979323846;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                         bb_valid;
  cplx_t                        bb_data;
  logic                         timing_valid;
  logic signed [NCO_WORD_W-1:0] frac_word;
  logic                         int_valid;
  logic signed [NCO_WORD_W-1:0] int_word;
  logic                         bin_valid;
  bin_beat_t                    bin;
  desc_t                        bin_desc;
  loop_cfg_t                    car_cfg;
  loop_cfg_t                    sam_cfg;
  loop_cfg_t                    tim_cfg;
  logic                         ir_valid;
  ir_beat_t                     ir;
  desc_t                        ir_desc;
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
      .i_flush        (1'b0),
      .i_bb_valid     (bb_valid),
      .i_bb_data      (bb_data),
      .i_timing_valid (timing_valid),
      .i_timing_count (BB_COUNT_W'(TIMING_COUNT)),
      .i_timing_mode  (mode),
      .i_timing_guard (guard),
      .i_frac_word    (frac_word),
      .i_int_valid    (int_valid),
      .i_int_word     (int_word),
      .i_constellation(CONST_QPSK),
      .i_rate         (RATE_1_2),
      .i_bin_valid    (bin_valid),
      .i_bin          (bin),
      .i_bin_desc     (bin_desc),
      .i_ir_valid     (ir_valid),
      .i_ir           (ir),
      .i_ir_desc      (ir_desc),
      .i_car_cfg      (car_cfg),
      .i_sam_cfg      (sam_cfg),
      .i_tim_cfg      (tim_cfg),
      .i_car_det      ('{acc_log2: 4'd0, window_log2: 4'd4}),
      .i_sam_det      ('{acc_log2: 4'd0, window_log2: 4'd4}),
      .i_dop_avg_log2 (4'd8),
      .i_tim_level    (8'h10),
      .i_tim_max_step (4'h4),
      .i_gain_step    (1'b0),
      .i_gain_ratio   ('0),
      .i_gain_inverse ('0),
      .i_tim_hold     (4'h8),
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
  // Scenario
  // ---------------------------------------------------------------------------
  string outdir;
  int    symbols;
  int    pilot_count;
  int    int_window;
  int    nu;
  int    ng;
  int    centre;
  real   carrier_offset [MAX_SYMBOLS];
  real   sampling_offset[MAX_SYMBOLS];
  real   signal_gain    [MAX_SYMBOLS];
  int    pilot_pos      [ MAX_PILOTS];
  real   channel_re     [ MAX_PILOTS];
  real   channel_im     [ MAX_PILOTS];
  real   noise_re       [MAX_SYMBOLS] [MAX_PILOTS];
  real   noise_im       [MAX_SYMBOLS] [MAX_PILOTS];
  int    profile_start;
  int    profile_points;
  int    tap_re         [4096];
  int    tap_im         [4096];

  // Gains as acq kp, ki, kr, trk kp, ki, kr, then threshold and count
  function automatic loop_cfg_t read_loop_cfg(input int file);
    int fields[8];
    for (int index = 0; index < 8; index++) void'($fscanf(file, "%d", fields[index]));
    return '{
        acq_kp: 4'(fields[0]),
        acq_ki: 4'(fields[1]),
        acq_kr: 4'(fields[2]),
        trk_kp: 4'(fields[3]),
        trk_ki: 4'(fields[4]),
        trk_kr: 4'(fields[5]),
        lock_thr: 16'(fields[6]),
        lock_count: 8'(fields[7])
    };
  endfunction

  task automatic load_scenario();
    int file;
    int fields[7];
    int cfg[6];
    file = $fopen({outdir, "/scenario.txt"}, "r");
    if (file == 0) $fatal(1, "tb: scenario.txt missing");
    for (int index = 0; index < 7; index++) void'($fscanf(file, "%d", fields[index]));
    mode        = mode_e'(fields[0][0]);
    guard       = guard_e'(fields[1][1:0]);
    symbols     = fields[2];
    pilot_count = fields[3];
    int_window  = fields[4];
    frac_word   = NCO_WORD_W'(fields[5]);
    int_word    = NCO_WORD_W'(fields[6]);
    car_cfg = read_loop_cfg(file);
    sam_cfg = read_loop_cfg(file);
    for (int s = 0; s < symbols; s++) begin
      void'($fscanf(file, "%f %f %f", carrier_offset[s], sampling_offset[s], signal_gain[s]));
    end
    for (int p = 0; p < pilot_count; p++) begin
      void'($fscanf(file, "%d %f %f", pilot_pos[p], channel_re[p], channel_im[p]));
    end
    for (int s = 0; s < symbols; s++) begin
      for (int p = 0; p < pilot_count; p++) begin
        if ($fscanf(file, "%f %f", noise_re[s][p], noise_im[s][p]) != 2)
          $fatal(1, "tb: short scenario file");
      end
    end
    $fclose(file);
    file = $fopen({outdir, "/profile.txt"}, "r");
    if (file == 0) $fatal(1, "tb: profile.txt missing");
    void'($fscanf(file, "%d %d", profile_start, profile_points));
    for (int index = 0; index < 6; index++) void'($fscanf(file, "%d", cfg[index]));
    tim_cfg = '{
        acq_kp: 4'(cfg[0]),
        acq_ki: 4'(cfg[1]),
        acq_kr: 4'hF,
        trk_kp: 4'(cfg[2]),
        trk_ki: 4'(cfg[3]),
        trk_kr: 4'hF,
        lock_thr: 16'(cfg[4]),
        lock_count: 8'(cfg[5])
    };
    for (int tap = 0; tap < profile_points; tap++) begin
      if ($fscanf(file, "%d %d", tap_re[tap], tap_im[tap]) != 2) $fatal(1, "tb: short profile");
    end
    $fclose(file);
    nu     = (mode == MODE_8K) ? NU_8K : NU_2K;
    ng     = nu >> (5 - int'(guard));
    centre = ((mode == MODE_8K) ? K_8K : K_2K) / 2;
  endtask

  // ---------------------------------------------------------------------------
  // Baseband stream and acquisition words
  // ---------------------------------------------------------------------------
  logic run;

  initial begin
    bb_valid = 1'b0;
    bb_data  = '0;
    wait (run);
    forever begin
      bb_valid <= 1'b1;
      @(posedge clk);
      bb_valid <= 1'b0;
      repeat (SPACING - 1) @(posedge clk);
    end
  end

  // ---------------------------------------------------------------------------
  // Windows, words in effect and pre-pass
  // ---------------------------------------------------------------------------
  // Each window is turned into its pilot bins from the words in effect at its
  // start: the phase advances over half of the previous window at the old
  // words, then over the guard and half of this window at the new ones.
  int result_file;
  int window_count = 0;
  int beat_count = 0;
  real phase = 0.0;
  real delay = 0.0;
  real last_residual;
  real last_rate;
  int window_nco[MAX_SYMBOLS];
  int window_sfo[MAX_SYMBOLS];
  int window_shift[MAX_SYMBOLS];
  desc_t window_desc;

  // The profile of window s arrives during window s + 2, as from the FFT
  task automatic send_profile(input int source);
    ir_desc           <= '0;
    ir_desc.mode      <= mode;
    ir_desc.guard     <= guard;
    ir_desc.seq       <= SEQ_W'(source);
    ir_desc.win_shift <= FFT_ADDR_W'(window_shift[source]);
    for (int tap = 0; tap < profile_points; tap++) begin
      ir_valid   <= 1'b1;
      ir.first   <= tap == 0;
      ir.last    <= tap == profile_points - 1;
      ir.tap     <= IR_ADDR_W'(tap);
      ir.data.re <= 16'(tap_re[tap]);
      ir.data.im <= 16'(tap_im[tap]);
      @(posedge clk);
      ir_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic send_prepass(input int s);
    real residual;
    real rate;
    real angle;
    real magnitude_re;
    real magnitude_im;
    real value_re;
    real value_im;
    real noisy_re;
    real noisy_im;
    real ramp;
    int  k;
    residual = carrier_offset[s] + real'(window_nco[s]) / 65536.0;
    rate     = sampling_offset[s] - real'(window_sfo[s]) / 16777216.0;
    if (s > 0) begin
      phase += 2.0 * PI / real'(nu) * (real'(nu) / 2.0 * last_residual +
                                      (real'(ng) + real'(nu) / 2.0) * residual);
      delay += real'(nu) / 2.0 * last_rate + (real'(ng) + real'(nu) / 2.0) * rate;
    end
    last_residual = residual;
    last_rate     = rate;
    bin_desc <= window_desc;
    for (int p = 0; p < pilot_count; p++) begin
      k            = pilot_pos[p] - centre;
      angle        = phase + 2.0 * PI * real'(k) * delay / real'(nu);
      magnitude_re = signal_gain[s] * (channel_re[p] * $cos(angle) - channel_im[p] * $sin(angle));
      magnitude_im = signal_gain[s] * (channel_re[p] * $sin(angle) + channel_im[p] * $cos(angle));
      noisy_re     = magnitude_re + noise_re[s][p];
      noisy_im     = magnitude_im + noise_im[s][p];
      // A window W samples earlier turns the whole bin k by -2*pi*k*W/Nu
      ramp         = -2.0 * PI * real'(k) * real'(window_shift[s]) / real'(nu);
      value_re     = noisy_re * $cos(ramp) - noisy_im * $sin(ramp);
      value_im     = noisy_re * $sin(ramp) + noisy_im * $cos(ramp);
      bin_valid   <= 1'b1;
      bin.pass    <= PASS_PILOT;
      bin.first   <= p == 0;
      bin.last    <= p == pilot_count - 1;
      bin.carrier <= BIN_W'(pilot_pos[p]);
      bin.data.re <= 16'($rtoi(value_re + ((value_re >= 0.0) ? 0.5 : -0.5)));
      bin.data.im <= 16'($rtoi(value_im + ((value_im >= 0.0) ? 0.5 : -0.5)));
      @(posedge clk);
      bin_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  initial begin
    bin_valid = 1'b0;
    bin       = '0;
    bin_desc  = '0;
    ir_valid  = 1'b0;
    ir        = '0;
    ir_desc   = '0;
    forever begin
      @(posedge clk);
      if (rst_n && win_valid) begin
        if (win.first) begin
          if (window_count < MAX_SYMBOLS) begin
            window_nco[window_count] = int'(nco_word);
            window_sfo[window_count]   = int'(sfo_word);
            window_shift[window_count] = int'(win_desc.win_shift);
            if (window_shift[window_count] >= nu / 2) window_shift[window_count] -= nu;
          end
          if (window_count - 2 >= profile_start && window_count % 2 == 0) begin
            fork
              send_profile(window_count - 2);
            join_none
          end
          window_desc = win_desc;
          beat_count  = 0;
          $fwrite(result_file, "%0d %0d %0d %0d %0d %0d %0d %0d\n", window_count,
                  int'(nco_word), int'(sfo_word), status.car_lock, status.sam_lock,
                  status.car_error, status.sam_error, int'(win_desc.win_shift));
          if (win_desc.seq != SEQ_W'(window_count)) begin
            $error("tb: window %0d carries seq %0d", window_count, win_desc.seq);
          end
        end
        beat_count++;
        if (beat_count == nu) begin
          if (window_count < symbols) send_prepass(window_count);
          window_count++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks on the word strobes
  // ---------------------------------------------------------------------------
  int errors = 0;
  int nco_updates = 0;
  int sfo_updates = 0;

  always @(posedge clk) begin
    if (rst_n && nco_update) nco_updates++;
    if (rst_n && sfo_update) sfo_updates++;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    load_scenario();
    result_file  = $fopen({outdir, "/result.txt"}, "w");
    timing_valid = 1'b0;
    int_valid    = 1'b0;
    run          = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    timing_valid <= 1'b1;
    @(posedge clk);
    timing_valid <= 1'b0;
    run          <= 1'b1;

    // The integer word arrives while window int_window is cut
    wait (window_count == int_window && win_valid && beat_count > 16);
    @(posedge clk);
    int_valid <= 1'b1;
    @(posedge clk);
    int_valid <= 1'b0;

    wait (window_count == symbols);
    repeat (100) @(posedge clk);
    $fclose(result_file);
    if (nco_updates == 0 || sfo_updates < 2) begin
      $error("tb: %0d NCO and %0d sampling updates", nco_updates, sfo_updates);
      errors++;
    end
    $display("tb: %0d windows, %0d NCO updates, %0d sampling updates", window_count, nco_updates,
             sfo_updates);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (8_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
