// =============================================================================
// tb.sv : correlator centroid of static multipath streams
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned SPACING = 20;
  localparam int unsigned MAX_SAMPLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                         flush;
  logic                         bb_valid;
  cplx_t                        bb_data;
  logic                         start;
  logic        [           3:0] read_log2;
  logic                         timing_valid;
  logic        [BB_COUNT_W-1:0] timing_count;
  mode_e                        timing_mode;
  guard_e                       timing_guard;
  logic signed [NCO_WORD_W-1:0] frac_word;
  logic                         int_valid;
  logic signed [NCO_WORD_W-1:0] int_word;
  acq_status_t                  status;
  centroid_t                    centroid;

  cdm_acq u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_bb_valid     (bb_valid),
      .i_bb_data      (bb_data),
      .i_start        (start),
      .i_mode         (MODE_2K),
      .i_guard        (GUARD_1_4),
      .i_auto_mode    (1'b0),
      .i_acq_edge_frac(8'd205),
      .i_acq_confirm  (4'd2),
      .i_acq_margin   (8'd24),
      .i_acq_avg_log2 (4'd2),
      .i_int_ratio    (8'd32),
      .i_read_log2    (read_log2),
      .i_win_shift    ('0),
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
      .o_status       (status),
      .o_centroid     (centroid)
  );

  // ---------------------------------------------------------------------------
  // Gathered delays
  // ---------------------------------------------------------------------------
  // Every window sum added to the centroid sums lies in the frame of its symbol,
  // Ng/2 - (Nu + Ng)/2 to Ng/2 + (Nu + Ng)/2 - 1 about the origin (2K, guard 1/4)
  localparam int FRAME_LOW = 256 - 1280;
  localparam int FRAME_HIGH = 256 + 1280 - 1;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_read.pos_valid_r &&
        ((int'(u_dut.u_read.pos_r) < FRAME_LOW) || (int'(u_dut.u_read.pos_r) > FRAME_HIGH))) begin
      $error("tb: delay %0d gathered outside the frame %0d to %0d", int'(u_dut.u_read.pos_r),
             FRAME_LOW, FRAME_HIGH);
    end
  end

  // ---------------------------------------------------------------------------
  // Centroid unit alone, 8K
  // ---------------------------------------------------------------------------
  // A single tap of known delay after a window moved by a known shift, so the
  // centroid must read the shift taken modulo Nu into (-Nu/2, Nu/2] plus the
  // delay.
  localparam logic [2:0] HYP_8K_1_4 = 3'b111;
  localparam int unsigned DIRECT_LEVEL = 4096;

  logic                         direct_flush;
  logic                         direct_timing_valid;
  logic        [FFT_ADDR_W-1:0] direct_shift;
  logic                         direct_valid;
  logic signed [          19:0] direct_re;
  logic        [BB_COUNT_W-1:0] direct_count;
  centroid_t                    direct_centroid;
  int                           direct_index;

  cdm_acq_read u_direct (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (direct_flush),
      .i_log2        (4'd2),
      .i_timing_valid(direct_timing_valid),
      .i_timing_count('0),
      .i_timing_mode (MODE_8K),
      .i_timing_guard(GUARD_1_4),
      .i_win_shift   (direct_shift),
      .i_valid       (direct_valid),
      .i_hyp         (HYP_8K_1_4),
      .i_re          (direct_re),
      .i_count       (direct_count),
      .o_centroid    (direct_centroid)
  );

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  string        outdir;
  int           result_file;
  int           case_index;
  logic  [31:0] samples     [MAX_SAMPLES];

  always @(posedge clk) begin
    if (rst_n && timing_valid) begin
      $fwrite(result_file, "timing %0d %0d\n", case_index, timing_count);
    end
    if (rst_n && centroid.valid) begin
      $fwrite(result_file, "centroid %0d %0d\n", case_index, int'(centroid.value));
    end
    if (rst_n && direct_centroid.valid) begin
      $fwrite(result_file, "direct %0d %0d\n", direct_index, int'(direct_centroid.value));
    end
  end

  initial begin
    int case_file;
    int sample_file;
    int case_count;
    int log2_field;
    int number;
    int length;
    int direct_file;
    int direct_cases;
    int shift_field;
    int delay_field;
    int symbols_field;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    case_file = $fopen({outdir, "/cases.txt"}, "r");
    if (case_file == 0) $fatal(1, "tb: cases.txt missing");
    result_file = $fopen({outdir, "/result.txt"}, "w");
    if ($fscanf(case_file, "%d %d", case_count, log2_field) != 2) $fatal(1, "tb: short header");
    read_log2           = 4'(log2_field);
    flush               = 1'b0;
    bb_valid            = 1'b0;
    bb_data             = '0;
    start               = 1'b0;
    case_index          = 0;
    direct_flush        = 1'b0;
    direct_timing_valid = 1'b0;
    direct_shift        = '0;
    direct_valid        = 1'b0;
    direct_re           = '0;
    direct_count        = '0;
    direct_index        = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int index = 0; index < case_count; index++) begin
      if ($fscanf(case_file, "%d %d", number, length) != 2) $fatal(1, "tb: short case line");
      if (length > MAX_SAMPLES) $fatal(1, "tb: case %0d too long", number);
      sample_file = $fopen($sformatf("%s/case%0d.hex", outdir, number), "r");
      if (sample_file == 0) $fatal(1, "tb: sample file missing");
      for (int sample = 0; sample < length; sample ++) begin
        if ($fscanf(sample_file, "%h", samples[sample]) != 1) $fatal(1, "tb: short sample file");
      end
      $fclose(sample_file);
      case_index = number;
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      for (int sample = 0; sample < length; sample ++) begin
        bb_valid <= 1'b1;
        bb_data  <= samples[sample];
        @(posedge clk);
        bb_valid <= 1'b0;
        repeat (SPACING - 1) @(posedge clk);
      end
      repeat (64) @(posedge clk);
    end

    // Single taps through the centroid unit alone
    direct_file = $fopen({outdir, "/direct.txt"}, "r");
    if (direct_file == 0) $fatal(1, "tb: direct.txt missing");
    if ($fscanf(direct_file, "%d", direct_cases) != 1) $fatal(1, "tb: short direct header");
    for (int index = 0; index < direct_cases; index++) begin
      if ($fscanf(direct_file, "%d %d %d", shift_field, delay_field, symbols_field) != 3) begin
        $fatal(1, "tb: short direct line");
      end
      direct_index = index;
      direct_shift <= FFT_ADDR_W'(shift_field);
      direct_flush <= 1'b1;
      @(posedge clk);
      direct_flush <= 1'b0;
      direct_timing_valid <= 1'b1;
      @(posedge clk);
      direct_timing_valid <= 1'b0;
      for (int sample = 1; sample < symbols_field * 10240; sample ++) begin
        direct_valid <= 1'b1;
        direct_count <= BB_COUNT_W'(sample);
        direct_re <= ((sample - (8192 - 1)) % 10240 == delay_field) ? 20'(DIRECT_LEVEL) : '0;
        @(posedge clk);
        direct_valid <= 1'b0;
        @(posedge clk);
      end
      repeat (64) @(posedge clk);
    end
    $fclose(direct_file);

    $fclose(case_file);
    $fclose(result_file);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (40_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
