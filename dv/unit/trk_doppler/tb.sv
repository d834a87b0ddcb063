// =============================================================================
// tb.sv : Doppler readout over pilot passes
// =============================================================================

module tb;
  import cdm_pkg::*;
  import cdm_trk_pkg::*;

  localparam int unsigned MAX_PILOTS = 256;
  localparam int unsigned PILOT_GAP = 2;
  localparam int unsigned COMMIT_WAIT = 24;
  localparam int unsigned PASS_TAIL = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                     clear;
  logic  [             3:0] avg_log2;
  logic                     pass_start;
  logic                     gain_step;
  logic  [GAIN_RATIO_W-1:0] gain_inverse;
  logic                     pilot_valid;
  logic  [     PILOT_W-1:0] pilot_index;
  cplx_t                    pilot_new;
  cplx_t                    pilot_old;
  logic                     commit;
  logic                     spread_valid;
  logic  [   DOPPLER_W-1:0] spread;

  cdm_trk_dop u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (1'b0),
      .i_clear       (clear),
      .i_avg_log2    (avg_log2),
      .i_pass_start  (pass_start),
      .i_gain_step   (gain_step),
      .i_gain_inverse(gain_inverse),
      .i_pilot_valid (pilot_valid),
      .i_pilot_index (pilot_index),
      .i_pilot_new   (pilot_new),
      .i_pilot_old   (pilot_old),
      .i_commit      (commit),
      .o_valid       (spread_valid),
      .o_spread      (spread)
  );

  // ---------------------------------------------------------------------------
  // Readouts
  // ---------------------------------------------------------------------------
  // A readout is taken in the clock after the output stage loads, whether or
  // not its value differs from the last one.
  string outdir;
  int    result_file;
  string case_name;
  int    pass_number;
  int    readouts;
  int    errors;
  logic  loaded;

  always @(posedge clk) begin
    loaded <= rst_n && u_dut.spread_go_r;
    if (loaded) begin
      $fwrite(result_file, "%s %0d %0d\n", case_name, pass_number, spread);
      readouts <= readouts + 1;
      if (!spread_valid) begin
        $error("tb: readout without the valid bit");
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  int    file;
  int    cases;
  int    passes;
  int    pilots;
  int    clear_after;
  int    taken;
  int    step;
  int    inverse;
  int    value_re;
  int    value_im;
  cplx_t history     [MAX_PILOTS];

  // A clear lands between the pilots and the commit of its pass, as a restart
  // can, so that pass must not enter the new block.
  task automatic run_pass(input int symbol, input bit clear_first);
    if ($fscanf(file, "%d %d %d", taken, step, inverse) != 3) $fatal(1, "tb: short cases.txt");
    pass_number = symbol;
    pass_start   <= 1'b1;
    gain_step    <= step != 0;
    gain_inverse <= GAIN_RATIO_W'(inverse);
    @(posedge clk);
    pass_start   <= 1'b0;
    gain_step    <= 1'b0;
    gain_inverse <= '0;
    for (int pilot = 0; pilot < pilots; pilot++) begin
      if ($fscanf(file, "%d %d", value_re, value_im) != 2) $fatal(1, "tb: short pass");
      pilot_valid  <= 1'b1;
      pilot_index  <= PILOT_W'(pilot);
      pilot_new.re <= sample_t'(value_re);
      pilot_new.im <= sample_t'(value_im);
      pilot_old    <= history[pilot];
      history[pilot].re = sample_t'(value_re);
      history[pilot].im = sample_t'(value_im);
      @(posedge clk);
      pilot_valid <= 1'b0;
      repeat (PILOT_GAP - 1) @(posedge clk);
    end
    repeat (COMMIT_WAIT) @(posedge clk);
    if (clear_first) begin
      clear <= 1'b1;
      @(posedge clk);
      clear <= 1'b0;
      @(posedge clk);
      if (spread_valid) begin
        $error("tb: readout still valid after a clear");
        errors++;
      end
    end
    if (taken != 0) begin
      commit <= 1'b1;
      @(posedge clk);
      commit <= 1'b0;
    end
    repeat (PASS_TAIL) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    file = $fopen({outdir, "/cases.txt"}, "r");
    if (file == 0) $fatal(1, "tb: cases.txt missing");
    result_file = $fopen({outdir, "/result.txt"}, "w");
    errors = 0;
    readouts = 0;
    clear = 1'b0;
    pass_start = 1'b0;
    gain_step = 1'b0;
    gain_inverse = '0;
    pilot_valid = 1'b0;
    pilot_index = '0;
    pilot_new = '0;
    pilot_old = '0;
    commit = 1'b0;
    avg_log2 = '0;
    void'($fscanf(file, "%d", cases));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int index = 0; index < cases; index++) begin
      if ($fscanf(file, "%s %d %d %d %d", case_name, avg_log2, passes, pilots, clear_after) != 5)
        $fatal(1, "tb: bad case header");
      for (int pilot = 0; pilot < MAX_PILOTS; pilot++) history[pilot] = '0;
      clear <= 1'b1;
      @(posedge clk);
      clear <= 1'b0;
      @(posedge clk);
      if (spread_valid) begin
        $error("tb: readout still valid after a clear");
        errors++;
      end
      for (int symbol = 0; symbol < passes; symbol++) begin
        run_pass(symbol, symbol == clear_after);
      end
    end
    $fclose(file);
    $fclose(result_file);
    $display("tb: %0d readouts", readouts);
    if (errors != 0) $fatal(1, "tb: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (20_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
