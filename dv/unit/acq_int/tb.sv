// =============================================================================
// tb.sv : integer offset search testbench
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned MAX_BINS = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                         flush;
  logic                         int_start;
  logic                         bin_valid;
  bin_beat_t                    bin;
  desc_t                        bin_desc;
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
      .i_bb_valid     (1'b0),
      .i_bb_data      ('0),
      .i_start        (1'b0),
      .i_mode         (MODE_2K),
      .i_guard        (GUARD_1_32),
      .i_auto_mode    (1'b1),
      .i_acq_edge_frac(8'd205),
      .i_acq_confirm  (4'd2),
      .i_acq_margin   (8'd24),
      .i_acq_avg_log2 (4'd2),
      .i_int_ratio    (8'd32),
      .i_read_log2    (4'd0),
      .i_win_shift    ('0),
      .i_int_start    (int_start),
      .i_bin_valid    (bin_valid),
      .i_bin          (bin),
      .i_bin_desc     (bin_desc),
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
  // Pre-pass driver
  // ---------------------------------------------------------------------------
  string outdir;
  int    errors = 0;
  int    carriers[MAX_BINS];
  int    values_re[MAX_BINS];
  int    values_im[MAX_BINS];
  int    valid_count;
  logic signed [NCO_WORD_W-1:0] valid_word;

  always @(posedge clk) begin
    if (flush) begin
      valid_count <= 0;
    end else if (int_valid) begin
      valid_count <= valid_count + 1;
      valid_word  <= int_word;
    end
  end

  task automatic send_pass(input string name, input int count, input int mode, input int seq);
    int file;
    file = $fopen(name, "r");
    if (file == 0) $fatal(1, "tb: %s missing", name);
    for (int index = 0; index < count; index++) begin
      if ($fscanf(file, "%d %d %d", carriers[index], values_re[index], values_im[index]) != 3)
        $fatal(1, "tb: short pre-pass file");
    end
    $fclose(file);
    bin_desc      <= '0;
    bin_desc.mode <= mode_e'(mode[0]);
    bin_desc.seq  <= 8'(seq);
    for (int index = 0; index < count; index++) begin
      bin_valid   <= 1'b1;
      bin.pass    <= PASS_PILOT;
      bin.first   <= index == 0;
      bin.last    <= index == count - 1;
      bin.carrier <= BIN_W'(carriers[index]);
      bin.data.re <= 16'(values_re[index]);
      bin.data.im <= 16'(values_im[index]);
      @(posedge clk);
      bin_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  initial begin
    int case_file;
    int case_count;
    int fields[5];
    int waited;
    int result_file;
    int offset;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    case_file = $fopen({outdir, "/cases.txt"}, "r");
    if (case_file == 0) $fatal(1, "tb: cases.txt missing");
    void'($fscanf(case_file, "%d", case_count));
    result_file = $fopen({outdir, "/result.txt"}, "w");
    flush       = 1'b0;
    int_start   = 1'b0;
    bin_valid   = 1'b0;
    bin         = '0;
    bin_desc    = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int index = 0; index < case_count; index++) begin
      for (int field = 0; field < 5; field++) begin
        if ($fscanf(case_file, "%d", fields[field]) != 1) $fatal(1, "tb: short case line");
      end
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
      // The search starts inside a pass, which is ignored. The first whole pass
      // after the start comes from the window taken before the fractional word
      // was applied and must be skipped although its successor follows in
      // sequence. A sequence gap follows, then the pair.
      fork
        begin
          repeat (200) @(posedge clk);
          int_start <= 1'b1;
        end
      join_none
      send_pass($sformatf("%s/case%0d_2.txt", outdir, fields[0]), fields[2], fields[1], 20);
      repeat (100) @(posedge clk);
      send_pass($sformatf("%s/case%0d_0.txt", outdir, fields[0]), fields[2], fields[1], 21);
      repeat (100) @(posedge clk);
      send_pass($sformatf("%s/case%0d_1.txt", outdir, fields[0]), fields[2], fields[1], 22);
      repeat (100) @(posedge clk);
      send_pass($sformatf("%s/case%0d_1.txt", outdir, fields[0]), fields[2], fields[1], 30);
      repeat (100) @(posedge clk);
      send_pass($sformatf("%s/case%0d_2.txt", outdir, fields[0]), fields[2], fields[1], 31);
      waited = 0;
      while (!status.int_done && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      int_start <= 1'b0;
      repeat (4) @(posedge clk);
      offset = int'($signed(status.int_offset));
      $display("case %0d offset %0d fail %0d valid %0d word %0d", index, offset, status.int_fail,
               valid_count, valid_word);
      $fwrite(result_file, "%0d %0d %0d %0d %0d %0d\n", index, status.int_done, offset,
              status.int_fail, valid_count, valid_word);
      if (!status.int_done) begin
        $error("tb: case %0d search did not finish", index);
        errors++;
      end else if (fields[4] != 0) begin
        if (!status.int_fail || valid_count != 0) begin
          $error("tb: case %0d noise passed the ratio test", index);
          errors++;
        end
      end else begin
        if (status.int_fail || valid_count != 1) begin
          $error("tb: case %0d ratio test failed", index);
          errors++;
        end
        if (status.int_offset != 5'(fields[3]) || valid_word != -(NCO_WORD_W'(fields[3]) <<< 16)) begin
          $error("tb: case %0d offset %0d word %0d, expected %0d", index, status.int_offset,
                 valid_word, fields[3]);
          errors++;
        end
      end
    end
    $fclose(result_file);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
