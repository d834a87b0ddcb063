// =============================================================================
// tb.sv : NCO shifter testbench
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic                         clk;
  logic                         rst_n;
  logic                         flush;
  logic                         in_valid;
  cplx_t                        in_data;
  mode_e                        mode;
  logic signed [NCO_WORD_W-1:0] word;
  logic                         update;
  logic                         out_valid;
  cplx_t                        out_data;

  string                        outdir;
  int                           event_file;
  int                           out_file;
  int                           events;
  int                           sent;
  int                           received;
  int                           failures;
  int                           cycle;

  cdm_fe_nco dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_flush (flush),
      .i_valid (in_valid),
      .i_data  (in_data),
      .i_mode  (mode),
      .i_word  (word),
      .i_update(update),
      .o_valid (out_valid),
      .o_data  (out_data)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
    if (out_valid) begin
      if ($isunknown(out_data)) begin
        $error("output %0d is unknown", received);
        failures++;
      end
      $fdisplay(out_file, "%0d %0d", int'(out_data.re), int'(out_data.im));
      received++;
    end
  end

  initial begin
    string kind;
    int a, b;
    failures = 0;
    cycle    = 0;
    sent     = 0;
    received = 0;
    rst_n    = 1'b0;
    flush    = 1'b0;
    in_valid = 1'b0;
    in_data  = '0;
    mode     = MODE_2K;
    word     = '0;
    update   = 1'b0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    event_file = $fopen({outdir, "/events.txt"}, "r");
    out_file   = $fopen({outdir, "/nco_out.txt"}, "w");
    if (event_file == 0 || out_file == 0) begin
      $fatal(1, "cannot open the case files in %s", outdir);
    end
    void'($fscanf(event_file, "%d", events));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int e = 0; e < events; e++) begin
      void'($fscanf(event_file, "%s %d %d", kind, a, b));
      if (kind == "U") begin
        mode   = mode_e'(a);
        word   = NCO_WORD_W'(b);
        update = 1'b1;
        @(negedge clk);
        update = 1'b0;
      end else if (kind == "F") begin
        repeat (BB_SLOT) @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
      end else begin
        in_valid = 1'b1;
        in_data  = '{re: SAMPLE_W'(a), im: SAMPLE_W'(b)};
        sent++;
        @(negedge clk);
        in_valid = 1'b0;
        repeat (BB_SLOT - 1) @(negedge clk);
      end
    end
    repeat (BB_SLOT) @(negedge clk);
    $fclose(out_file);
    if (received != sent) begin
      $error("%0d outputs for %0d inputs", received, sent);
      failures++;
    end
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d failures", failures);
    end
    $finish;
  end

endmodule
