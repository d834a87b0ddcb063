// =============================================================================
// tb.sv : acquisition timing, guard and fractional offset testbench
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned SPACING = 32;
  localparam int unsigned MAX_CASES = 32;
  localparam int unsigned MAX_SAMPLES = 80000;
  localparam int FRAC_TOL = 1966;  // 0.03 spacing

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
  mode_e                        mode;
  guard_e                       guard;
  logic                         auto_mode;
  logic        [           7:0] edge_frac;
  logic        [           3:0] confirm;
  logic        [           7:0] margin;
  logic        [           3:0] avg_log2;
  logic                         timing_valid;
  logic        [BB_COUNT_W-1:0] timing_count;
  mode_e                        timing_mode;
  guard_e                       timing_guard;
  logic signed [NCO_WORD_W-1:0] frac_word;
  logic                         int_valid;
  logic signed [NCO_WORD_W-1:0] int_word;
  acq_status_t                  status;

  cdm_acq u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_bb_valid     (bb_valid),
      .i_bb_data      (bb_data),
      .i_start        (start),
      .i_mode         (mode),
      .i_guard        (guard),
      .i_auto_mode    (auto_mode),
      .i_acq_edge_frac(edge_frac),
      .i_acq_confirm  (confirm),
      .i_acq_margin   (margin),
      .i_acq_avg_log2 (avg_log2),
      .i_int_ratio    (8'd32),
      .i_read_log2    (4'd0),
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
      // verilator lint_off PINCONNECTEMPTY
      .o_centroid     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  string        outdir;
  int           errors = 0;
  logic  [31:0] samples    [MAX_SAMPLES];

  initial begin
    int case_file;
    int result_file;
    int sample_file;
    int case_count;
    int fields[13];
    int stop;
    int decision_sample;
    int length;
    int error;
    int period;
    int nu;
    bit seen;

    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    case_file = $fopen({outdir, "/cases.txt"}, "r");
    if (case_file == 0) $fatal(1, "tb: cases.txt missing");
    result_file = $fopen({outdir, "/result.txt"}, "w");
    void'($fscanf(case_file, "%d", case_count));

    flush     = 1'b0;
    bb_valid  = 1'b0;
    bb_data   = '0;
    start     = 1'b0;
    mode      = MODE_2K;
    guard     = GUARD_1_32;
    auto_mode = 1'b1;
    edge_frac = 8'd230;
    confirm   = 4'd2;
    margin    = 8'd24;
    avg_log2  = 4'd2;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int index = 0; index < case_count; index++) begin
      for (int field = 0; field < 13; field++) begin
        if ($fscanf(case_file, "%d", fields[field]) != 1) $fatal(1, "tb: short case line");
      end
      length = fields[1];
      sample_file = $fopen($sformatf("%s/case%0d.hex", outdir, fields[0]), "r");
      if (sample_file == 0) $fatal(1, "tb: sample file missing");
      for (int sample = 0; sample < length; sample ++) begin
        void'($fscanf(sample_file, "%h", samples[sample]));
      end
      $fclose(sample_file);

      auto_mode <= fields[2][0];
      mode      <= mode_e'(fields[3][0]);
      guard     <= guard_e'(fields[4][1:0]);
      edge_frac <= 8'(fields[5]);
      confirm   <= 4'(fields[6]);
      margin    <= 8'(fields[7]);
      avg_log2  <= 4'(fields[8]);
      flush     <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;

      // Field 12 asks for the whole stream, for the mode-change monitor
      seen = 1'b0;
      stop = 0;
      for (int sample = 0; sample < length && stop == 0; sample ++) begin
        bb_valid <= 1'b1;
        bb_data  <= samples[sample];
        @(posedge clk);
        bb_valid <= 1'b0;
        for (int gap = 1; gap < SPACING; gap++) begin
          @(posedge clk);
          if (timing_valid) begin
            seen = 1'b1;
            decision_sample = sample;
            if (fields[12] == 0) stop = 1;
          end
        end
      end
      if (fields[12] != 0 && status.mode_change != (fields[12] == 1)) begin
        $error("tb: case %0d mode change flag %0d", index, status.mode_change);
        errors++;
      end
      if (fields[12] == 0 && status.mode_change) begin
        $error("tb: case %0d mode change flag before the stream changed", index);
        errors++;
      end

      if (!seen) begin
        $error("tb: case %0d no timing decision", index);
        errors++;
        $fwrite(result_file, "%0d -1 0 0 0 0 0\n", index);
        continue;
      end

      period = fields[10];
      nu     = fields[3] != 0 ? 8192 : 2048;
      error  = int'(timing_count) - fields[9];
      error  = ((error % period) + period + period / 2) % period - period / 2;
      $fwrite(result_file, "%0d %0d %0d %0d %0d %0d %0d\n", index, timing_count, timing_mode,
              timing_guard, frac_word, error, decision_sample);
      if (error > nu / 24 || error < -nu / 24) begin
        $error("tb: case %0d timing error %0d samples", index, error);
        errors++;
      end
      if (timing_mode != mode_e'(fields[3][0]) || timing_guard != guard_e'(fields[4][1:0])) begin
        $error("tb: case %0d detected mode %0d guard %0d", index, timing_mode, timing_guard);
        errors++;
      end
      error = ((int'(frac_word) - fields[11]) % 65536 + 65536 + 32768) % 65536 - 32768;
      if (error > FRAC_TOL || error < -FRAC_TOL) begin
        $error("tb: case %0d fractional word %0d expected %0d", index, frac_word, fields[11]);
        errors++;
      end
      if (!status.found) begin
        $error("tb: case %0d status found low", index);
        errors++;
      end
    end
    $fclose(result_file);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (60_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
