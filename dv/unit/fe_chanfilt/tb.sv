// =============================================================================
// tb.sv : channel filter testbench, stimulus file in, output file out
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned EVENT_SAMPLE = 0;
  localparam int unsigned EVENT_FLUSH = 1;
  localparam int unsigned EVENT_RESET = 2;
  localparam int unsigned EVENT_IDLE = 3;

  logic  clk;
  logic  rst_n;
  logic  flush;
  logic  in_valid;
  cplx_t in_data;
  logic  out_valid;
  cplx_t out_data;

  string outdir;
  int    stimulus_file;
  int    out_file;
  int    events;
  int    failures;
  int    cycle;
  int    segment;
  int    outputs;

  cdm_fe_chanfilt dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_valid(in_valid),
      .i_data (in_data),
      .o_valid(out_valid),
      .o_data (out_data)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Watchdog and output capture
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
    if (out_valid && rst_n && !flush) begin
      if ($isunknown(out_data)) begin
        $error("output %0d of segment %0d is unknown", outputs, segment);
        failures++;
      end
      $fdisplay(out_file, "%0d %0d %0d", segment, int'(out_data.re), int'(out_data.im));
      outputs++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic play_event();
    int kind, clocks, re, im;
    void'($fscanf(stimulus_file, "%d %d %d %d", kind, clocks, re, im));
    case (kind)
      EVENT_SAMPLE: begin
        repeat (clocks - 1) @(negedge clk);
        in_valid   = 1'b1;
        in_data.re = SAMPLE_W'(re);
        in_data.im = SAMPLE_W'(im);
        @(negedge clk);
        in_valid = 1'b0;
        in_data  = '0;
      end
      EVENT_FLUSH, EVENT_RESET: begin
        segment++;
        if (kind == EVENT_FLUSH) begin
          flush = 1'b1;
        end else begin
          rst_n = 1'b0;
        end
        repeat (clocks) @(negedge clk);
        flush = 1'b0;
        rst_n = 1'b1;
      end
      EVENT_IDLE: begin
        repeat (clocks) @(negedge clk);
      end
      default: begin
        $fatal(1, "unknown event kind %0d", kind);
      end
    endcase
  endtask

  initial begin
    failures = 0;
    cycle    = 0;
    segment  = -1;
    outputs  = 0;
    rst_n    = 1'b0;
    flush    = 1'b0;
    in_valid = 1'b0;
    in_data  = '0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    stimulus_file = $fopen({outdir, "/stimulus.txt"}, "r");
    out_file      = $fopen({outdir, "/out.txt"}, "w");
    if (stimulus_file == 0 || out_file == 0) begin
      $fatal(1, "cannot open the files in %s", outdir);
    end
    void'($fscanf(stimulus_file, "%d", events));
    @(negedge clk);
    for (int n = 0; n < events; n++) begin
      play_event();
    end
    $fclose(out_file);
    if (outputs == 0) begin
      $error("no output at all");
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
