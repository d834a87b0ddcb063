// =============================================================================
// tb.sv : pilot coherence test over signal and noise passes
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned SUM_W = 32;
  // The rotator ends a pass 40 clocks after its last pilot
  localparam int unsigned DONE_GAP = 18;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                    pass_start;
  logic                    product_valid;
  logic signed [SUM_W-1:0] product_re;
  logic signed [SUM_W-1:0] product_im;
  logic signed [BIN_W-1:0] product_centred;
  logic                    pass_done;
  logic                    signal_valid;
  logic                    signal;

  cdm_trk_signal u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (1'b0),
      .i_pass_start     (pass_start),
      .i_product_valid  (product_valid),
      .i_product_re     (product_re),
      .i_product_im     (product_im),
      .i_product_centred(product_centred),
      .i_pass_done      (pass_done),
      .o_valid          (signal_valid),
      .o_signal         (signal)
  );

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  string outdir;
  int    file;
  int    result_file;
  int    passes;
  int    pilots;
  int    index;
  int    value_re;
  int    value_im;
  int    results = 0;

  always @(posedge clk) begin
    if (rst_n && signal_valid) begin
      $fwrite(result_file, "%0d\n", signal);
      results++;
    end
  end

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    file = $fopen({outdir, "/passes.txt"}, "r");
    if (file == 0) $fatal(1, "tb: passes.txt missing");
    result_file = $fopen({outdir, "/result.txt"}, "w");
    void'($fscanf(file, "%d", passes));
    pass_start      = 1'b0;
    product_valid   = 1'b0;
    product_re      = '0;
    product_im      = '0;
    product_centred = '0;
    pass_done       = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int pass = 0; pass < passes; pass++) begin
      if ($fscanf(file, "%d", pilots) != 1) $fatal(1, "tb: short passes.txt");
      pass_start <= 1'b1;
      @(posedge clk);
      pass_start <= 1'b0;
      repeat (3) @(posedge clk);
      for (int pilot = 0; pilot < pilots; pilot++) begin
        if ($fscanf(file, "%d %d %d", index, value_re, value_im) != 3) begin
          $fatal(1, "tb: short pass %0d", pass);
        end
        product_valid   <= 1'b1;
        product_re      <= SUM_W'(value_re);
        product_im      <= SUM_W'(value_im);
        product_centred <= BIN_W'(index);
        @(posedge clk);
        product_valid <= 1'b0;
        @(posedge clk);
      end
      repeat (DONE_GAP) @(posedge clk);
      pass_done <= 1'b1;
      @(posedge clk);
      pass_done <= 1'b0;
      repeat (12) @(posedge clk);
    end
    $fclose(file);
    $fclose(result_file);
    $display("tb: %0d passes, %0d decisions", passes, results);
    if (results == passes) $display("TEST PASSED");
    else $error("tb: %0d decisions for %0d passes", results, passes);
    $finish;
  end

  initial begin
    repeat (10_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
