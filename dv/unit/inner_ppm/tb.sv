// =============================================================================
// tb.sv : inner receiver front half under a sampling offset
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned NU = NU_8K;
  localparam int unsigned NG = NU_8K / 32;
  localparam int unsigned PERIOD = NU + NG;
  localparam int unsigned MAX_BLOCKS = 64;
  // The correlator starts once the in-band gain has made its four full steps,
  // and must report within its delay-line fill and eight symbol periods.
  localparam int unsigned START_SAMPLE = 5120;
  localparam int unsigned TIMING_LIMIT = 10240 + 8 * PERIOD;
  localparam int unsigned MIN_WINDOWS = 20;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned DRAIN_CLOCKS = 4000;
  localparam longint RUN_WATCHDOG_CYCLES = 16_000_000;
  localparam longint FARROW_ONE = 64'sd1 << 30;
  localparam longint TRIM_ONE = 64'sd1 << 14;
  // The count tolerance covers the decimation phases of the half-band, the
  // Farrow and the channel filter. A lost sample shifts the mean lag by one.
  localparam real COUNT_TOLERANCE = 2.0;
  localparam real DRIFT_TOLERANCE = 0.5;
  localparam sample_t SAMPLE_MAX = 16'sh7FFF;
  localparam sample_t SAMPLE_MIN = 16'sh8000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  logic                         adc_valid;
  logic signed [     ADC_W-1:0] adc_data;
  logic        [AGC_GAIN_W-1:0] agc_gain;
  logic                         agc_update;
  logic                         bb_valid;
  cplx_t                        bb_data;
  fe_status_t                   fe_status;
  mode_e                        nco_mode;
  logic signed [NCO_WORD_W-1:0] nco_word;
  logic                         nco_update;
  logic signed [SFO_WORD_W-1:0] trk_sfo_word;
  logic                         trk_sfo_update;
  logic signed [SFO_WORD_W-1:0] sfo_trim;
  logic                         sfo_load;
  logic signed [SFO_WORD_W-1:0] sfo_word;
  logic                         sfo_update;
  logic                         fe_window_start;

  // The sampling loop is not in this release, so the testbench adds the word
  // a settled loop would give. The Farrow then runs off its nominal rate.
  assign sfo_word   = trk_sfo_word + sfo_trim;
  assign sfo_update = trk_sfo_update || sfo_load;

  cdm_fe u_fe (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (1'b0),
      .i_adc_valid      (adc_valid),
      .i_adc_data       (adc_data),
      .i_bandwidth      (BW_8MHZ),
      .i_agc_target     (12'h0C0),
      .i_agc_window_log2(4'hA),
      .i_agc_gain_shift (4'h4),
      .i_agc_lock_band  (8'h10),
      .i_agc_gain_init  (12'h800),
      .i_agc_hold       (1'b0),
      .i_agc_restart    (1'b0),
      .i_dc_shift       (4'hC),
      .i_bb_target      (12'h157),
      .i_nco_mode       (nco_mode),
      .i_nco_word       (nco_word),
      .i_nco_update     (nco_update),
      .i_sfo_word       (sfo_word),
      .i_sfo_update     (sfo_update),
      .i_window_start   (fe_window_start),
      .i_gain_hold      (1'b0),
      .i_bb_band        (8'h20),
      .i_bb_hyst        (8'h08),
      .i_tuner_band     (8'hC0),
      .o_agc_gain       (agc_gain),
      .o_agc_update     (agc_update),
      .o_bb_valid       (bb_valid),
      .o_bb_data        (bb_data),
      .o_status         (fe_status)
  );

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  logic                         start;
  logic                         timing_valid;
  logic        [BB_COUNT_W-1:0] timing_count;
  mode_e                        timing_mode;
  guard_e                       timing_guard;
  logic signed [NCO_WORD_W-1:0] frac_word;
  logic                         int_valid;
  logic signed [NCO_WORD_W-1:0] int_word;
  acq_status_t                  acq_status;

  cdm_acq u_acq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (1'b0),
      .i_bb_valid     (bb_valid),
      .i_bb_data      (bb_data),
      .i_start        (start),
      .i_mode         (MODE_8K),
      .i_guard        (GUARD_1_32),
      .i_auto_mode    (1'b0),
      .i_acq_edge_frac(8'd205),
      .i_acq_confirm  (4'd2),
      .i_acq_margin   (8'd24),
      .i_acq_avg_log2 (4'd0),
      .i_int_ratio    (8'd32),
      .i_int_start    (1'b0),
      .i_bin_valid    (1'b0),
      .i_bin          ('0),
      .i_bin_desc     ('0),
      .o_timing_valid (timing_valid),
      .o_timing_count (timing_count),
      .o_timing_mode  (timing_mode),
      .o_timing_guard (timing_guard),
      .o_frac_word    (frac_word),
      .o_int_valid    (int_valid),
      .o_int_word     (int_word),
      .o_status       (acq_status)
  );

  // ---------------------------------------------------------------------------
  // Tracking
  // ---------------------------------------------------------------------------
  logic       win_valid;
  win_beat_t  win;
  desc_t      win_desc;
  logic       cell_valid;
  cell_beat_t rotated;
  desc_t      cell_desc;

  assign fe_window_start = win_valid && win.first;

  cdm_trk u_trk (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (1'b0),
      .i_bb_valid     (bb_valid),
      .i_bb_data      (bb_data),
      .i_timing_valid (timing_valid),
      .i_timing_count (timing_count),
      .i_timing_mode  (timing_mode),
      .i_timing_guard (timing_guard),
      .i_frac_word    (frac_word),
      .i_int_valid    (int_valid),
      .i_int_word     (int_word),
      .i_constellation(CONST_64QAM),
      .i_rate         (RATE_2_3),
      .i_bin_valid    (1'b0),
      .i_bin          ('0),
      .i_bin_desc     ('0),
      .i_ir_valid     (1'b0),
      .i_ir           ('0),
      .i_ir_desc      ('0),
      .i_car_cfg      ('0),
      .i_sam_cfg      ('0),
      .i_tim_cfg      ('0),
      .i_car_det      ('{acc_log2: 4'd0, window_log2: 4'd4}),
      .i_sam_det      ('{acc_log2: 4'd0, window_log2: 4'd4}),
      .i_dop_avg_log2 (4'd8),
      .i_tim_level    ('0),
      .i_tim_max_step ('0),
      .i_gain_step    (1'b0),
      .i_gain_ratio   ('0),
      .i_gain_inverse ('0),
      .i_tim_hold     ('0),
      .i_tim_forget   (8'd64),
      .o_win_valid    (win_valid),
      .o_win          (win),
      .o_win_desc     (win_desc),
      .o_cell_valid   (cell_valid),
      .o_cell         (rotated),
      .o_cell_desc    (cell_desc),
      .o_nco_mode     (nco_mode),
      .o_nco_word     (nco_word),
      .o_nco_update   (nco_update),
      .o_sfo_word     (trk_sfo_word),
      .o_sfo_update   (trk_sfo_update),
      // verilator lint_off PINCONNECTEMPTY
      .o_extent       (),
      .o_status       ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  int     errors = 0;
  longint cycle = 0;
  longint run_start_cycle = 0;
  real    transmitter_per_adc;
  real    bb_per_adc;
  string  label;

  int     adc_count;
  int     bb_count;
  longint last_bb_cycle;
  int     min_spacing;
  int     max_spacing;
  int     saturated;
  real    block_sum           [MAX_BLOCKS];
  int     block_samples       [MAX_BLOCKS];
  logic   last_edge_strobe;
  cplx_t  last_edge_data;
  int     last_edge_index;

  int     start_sample;
  int     timing_pulses;
  int     timing_sample;
  int     first_start;
  logic   first_start_known;
  logic   mode_change_seen;

  int     windows_started;
  int     windows_done;
  logic   window_open;
  int     window_beats;
  int     window_first;
  int     window_seq;
  logic   window_faulty;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - run_start_cycle > RUN_WATCHDOG_CYCLES) begin
      $fatal(1, "tb: %s watchdog after %0d cycles", label, cycle - run_start_cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Front-end monitor
  // ---------------------------------------------------------------------------
  function automatic void clear_run();
    adc_count        = 0;
    bb_count         = 0;
    last_bb_cycle    = 0;
    min_spacing      = 1 << 30;
    max_spacing      = 0;
    saturated        = 0;
    last_edge_strobe = 1'b0;
    last_edge_data   = '0;
    last_edge_index  = 0;
    for (int block = 0; block < MAX_BLOCKS; block++) begin
      block_sum[block]     = 0.0;
      block_samples[block] = 0;
    end
    start_sample      = -1;
    timing_pulses     = 0;
    timing_sample     = -1;
    first_start       = 0;
    first_start_known = 1'b0;
    mode_change_seen  = 1'b0;
    windows_started   = 0;
    windows_done      = 0;
    window_open       = 1'b0;
    window_beats      = 0;
    window_first      = 0;
    window_seq        = 0;
    window_faulty     = 1'b0;
  endfunction

  function automatic void check_bb_sample();
    int  spacing;
    int  block;
    real lag;

    if (bb_count > 0) begin
      spacing = int'(cycle - last_bb_cycle);
      if (spacing < min_spacing) min_spacing = spacing;
      if (spacing > max_spacing) max_spacing = spacing;
      if (spacing < BB_SLOT) begin
        $error("tb: %s baseband samples %0d and %0d only %0d clocks apart", label, bb_count - 1,
               bb_count, spacing);
        errors++;
      end
    end
    last_bb_cycle = cycle;

    if (bb_data.re == SAMPLE_MAX || bb_data.re == SAMPLE_MIN || bb_data.im == SAMPLE_MAX ||
        bb_data.im == SAMPLE_MIN) begin
      saturated++;
    end

    // Samples still in flight behind the ADC, averaged per symbol period
    lag   = real'(adc_count) * bb_per_adc - real'(bb_count + 1);
    block = bb_count / PERIOD;
    if (block < MAX_BLOCKS) begin
      block_sum[block] += lag;
      block_samples[block]++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Acquisition monitor
  // ---------------------------------------------------------------------------
  function automatic void check_timing();
    longint count;

    timing_pulses++;
    timing_sample = bb_count;
    if (timing_pulses > 1) begin
      $error("tb: %s second timing report at sample %0d", label, bb_count);
      errors++;
    end
    if (timing_mode != MODE_8K || timing_guard != GUARD_1_32) begin
      $error("tb: %s timing report for mode %0d guard %0d", label, timing_mode, timing_guard);
      errors++;
    end
    if (start_sample < 0 || bb_count - start_sample > TIMING_LIMIT) begin
      $error("tb: %s timing report at sample %0d, correlator started at %0d", label, bb_count,
             start_sample);
      errors++;
    end

    // First window at the reported count, moved forward by whole periods
    // past the samples already seen
    count = longint'(timing_count);
    while (count < longint'(bb_count)) count += longint'(PERIOD);
    first_start       = int'(count);
    first_start_known = !bb_valid;
  endfunction

  // ---------------------------------------------------------------------------
  // Window monitor
  // ---------------------------------------------------------------------------
  function automatic void check_window_beat();
    int index;

    if (!last_edge_strobe) begin
      $error("tb: %s window beat without a baseband sample one clock earlier", label);
      errors++;
      return;
    end
    index = last_edge_index;

    if (win.first) begin
      if (window_open && window_beats < NU) begin
        $error("tb: %s window %0d cut short after %0d beats", label, windows_started - 1,
               window_beats);
        errors++;
      end
      if (win_desc.mode != MODE_8K || win_desc.guard != GUARD_1_32) begin
        $error("tb: %s window at sample %0d stamped mode %0d guard %0d", label, index,
               win_desc.mode, win_desc.guard);
        errors++;
      end
      if (windows_started == 0) begin
        if (timing_pulses == 0) begin
          $error("tb: %s window at sample %0d before any timing report", label, index);
          errors++;
        end
        if (first_start_known && index != first_start) begin
          $error("tb: %s first window at sample %0d, expected %0d", label, index, first_start);
          errors++;
        end
        if (win_desc.seq != '0 || !win_desc.seq_break) begin
          $error("tb: %s first window seq %0d seq_break %0d", label, win_desc.seq,
                 win_desc.seq_break);
          errors++;
        end
      end else begin
        if (index - window_first != PERIOD) begin
          $error("tb: %s window %0d starts %0d samples after the one before", label,
                 windows_started, index - window_first);
          errors++;
        end
        if (win_desc.seq != SEQ_W'(window_seq + 1)) begin
          $error("tb: %s window %0d seq %0d after %0d", label, windows_started, win_desc.seq,
                 window_seq);
          errors++;
        end
        if (win_desc.seq_break) begin
          $error("tb: %s window %0d carries seq_break", label, windows_started);
          errors++;
        end
      end
      window_open   = 1'b1;
      window_faulty = 1'b0;
      window_beats  = 0;
      window_first  = index;
      window_seq    = int'(win_desc.seq);
      windows_started++;
    end else if (!window_open) begin
      $error("tb: %s window beat of sample %0d outside a window", label, index);
      errors++;
      window_open   = 1'b1;
      window_faulty = 1'b1;
      window_beats  = NU + 1;
    end

    // Report the first fault of a window only, to keep the log short
    if (!window_faulty) begin
      if (window_beats == NU) begin
        $error("tb: %s window %0d runs past %0d beats", label, windows_started - 1, NU);
        errors++;
        window_faulty = 1'b1;
      end else if (index != window_first + window_beats) begin
        $error("tb: %s beat %0d of window %0d carries sample %0d, expected %0d", label,
               window_beats, windows_started - 1, index, window_first + window_beats);
        errors++;
        window_faulty = 1'b1;
      end else if (win.data != last_edge_data) begin
        $error("tb: %s beat %0d of window %0d differs from sample %0d", label, window_beats,
               windows_started - 1, index);
        errors++;
        window_faulty = 1'b1;
      end
    end
    window_beats++;
    if (window_beats == NU) windows_done++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_run();
    end else begin
      if (win_valid) check_window_beat();
      if (timing_valid) check_timing();
      if (acq_status.mode_change && !mode_change_seen) begin
        $error("tb: %s acquisition reports a mode change at sample %0d", label, bb_count);
        errors++;
        mode_change_seen = 1'b1;
      end
      if (adc_valid) adc_count++;
      last_edge_strobe = bb_valid;
      if (bb_valid) begin
        check_bb_sample();
        last_edge_data  = bb_data;
        last_edge_index = bb_count;
        bb_count++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results of a run
  // ---------------------------------------------------------------------------
  task automatic report_run();
    real expected;
    real reference;
    real drift;
    real worst_drift;
    int  complete_blocks;

    expected = real'(adc_count) * bb_per_adc;
    $display("METRIC %s_adc_samples %0d", label, adc_count);
    $display("METRIC %s_bb_transmitter %0.2f", label, real'(adc_count) * transmitter_per_adc);
    $display("METRIC %s_bb_expected %0.2f", label, expected);
    $display("METRIC %s_bb_seen %0d", label, bb_count);
    $display("METRIC %s_bb_count_error %0.2f", label, real'(bb_count) - expected);
    if (real'(bb_count) - expected > COUNT_TOLERANCE ||
        expected - real'(bb_count) > COUNT_TOLERANCE) begin
      $error("tb: %s %0d baseband samples, %0.2f expected from %0d ADC samples", label, bb_count,
             expected, adc_count);
      errors++;
    end

    // A lost or extra sample moves the mean lag of every later period by one
    complete_blocks = bb_count / PERIOD;
    if (complete_blocks > MAX_BLOCKS) complete_blocks = MAX_BLOCKS;
    worst_drift = 0.0;
    reference   = block_sum[0] / real'(block_samples[0]);
    for (int block = 1; block < complete_blocks; block++) begin
      drift = block_sum[block] / real'(block_samples[block]) - reference;
      if (drift < 0.0) drift = -drift;
      if (drift > worst_drift) worst_drift = drift;
    end
    $display("METRIC %s_bb_lag_first_period %0.3f", label, reference);
    $display("METRIC %s_bb_lag_drift_max %0.3f", label, worst_drift);
    if (complete_blocks < 2 || worst_drift > DRIFT_TOLERANCE) begin
      $error("tb: %s baseband lag moves by %0.3f samples over %0d periods", label, worst_drift,
             complete_blocks);
      errors++;
    end

    $display("METRIC %s_bb_spacing_min %0d", label, min_spacing);
    $display("METRIC %s_bb_spacing_max %0d", label, max_spacing);
    $display("METRIC %s_bb_saturated %0d", label, saturated);
    if (saturated != 0) begin
      $error("tb: %s %0d baseband samples at full scale", label, saturated);
      errors++;
    end

    $display("METRIC %s_timing_samples_after_start %0d", label, timing_sample - start_sample);
    if (timing_pulses == 0) begin
      $error("tb: %s no timing report", label);
      errors++;
    end
    if (!acq_status.found) begin
      $error("tb: %s acquisition status found is low", label);
      errors++;
    end
    $display("METRIC %s_first_window_sample %0d", label, first_start);
    $display("METRIC %s_windows_started %0d", label, windows_started);
    $display("METRIC %s_windows_complete %0d", label, windows_done);
    if (windows_done < MIN_WINDOWS) begin
      $error("tb: %s only %0d complete windows", label, windows_done);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic run(input string outdir, input int run_file);
    int    ppm;
    int    trim;
    string name;
    int    length;
    int    adc_file;
    int    sample;
    longint step;

    if ($fscanf(run_file, "%d %d %s %d", ppm, trim, name, length) != 4) begin
      $fatal(1, "tb: short line in runs.txt");
    end
    adc_file = $fopen({outdir, "/", name}, "r");
    if (adc_file == 0) $fatal(1, "tb: %s missing", name);
    label = ppm < 0 ? $sformatf("m%0d", -ppm) : $sformatf("p%0d", ppm);
    label = {label, trim == 0 ? "_notrim" : "_trim"};
    transmitter_per_adc = 1.0 / (4.0 * (1.0 + real'(ppm) * 1.0e-6));

    // Farrow step at 8 MHz, then half-band and channel filter halve the rate
    step = FARROW_ONE - ((TRIM_ONE * longint'(trim)) >>> 8);
    bb_per_adc = real'(FARROW_ONE) / (4.0 * real'(step));

    @(negedge clk);
    rst_n           = 1'b0;
    sfo_trim        = SFO_WORD_W'(trim);
    run_start_cycle = cycle;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    sfo_load = 1'b1;
    @(negedge clk);
    sfo_load = 1'b0;
    @(negedge clk);

    for (int n = 0; n < length; n++) begin
      if ($fscanf(adc_file, "%d", sample) != 1) $fatal(1, "tb: %s ends at %0d", name, n);
      adc_valid = 1'b1;
      adc_data  = ADC_W'(sample);
      @(negedge clk);
      adc_valid = 1'b0;
      if (start_sample < 0 && bb_count >= START_SAMPLE) begin
        start        = 1'b1;
        start_sample = bb_count;
        @(negedge clk);
        start = 1'b0;
        repeat (ADC_PERIOD - 2) @(negedge clk);
      end else begin
        repeat (ADC_PERIOD - 1) @(negedge clk);
      end
    end
    $fclose(adc_file);
    repeat (DRAIN_CLOCKS) @(negedge clk);
    report_run();
  endtask

  initial begin
    string outdir;
    int    run_file;
    int    runs;

    adc_valid = 1'b0;
    adc_data  = '0;
    start     = 1'b0;
    sfo_trim  = '0;
    sfo_load  = 1'b0;
    label     = "";
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    run_file = $fopen({outdir, "/runs.txt"}, "r");
    if (run_file == 0) $fatal(1, "tb: runs.txt missing");
    if ($fscanf(run_file, "%d", runs) != 1 || runs < 2) $fatal(1, "tb: runs.txt names no runs");
    for (int index = 0; index < runs; index++) run(outdir, run_file);
    $fclose(run_file);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_bb_known :
  assert property (@(posedge clk) disable iff (!rst_n) bb_valid |-> !$isunknown(bb_data))
  else $error("tb: unknown baseband sample");

  a_win_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> $past(bb_valid))
  else $error("tb: window beat without a sample");

  a_timing_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) timing_valid |=> !timing_valid)
  else $error("tb: timing pulse longer than one clock");

endmodule
