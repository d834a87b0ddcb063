// =============================================================================
// tb.sv : reciprocal testbench at one value per clock
// =============================================================================

module tb;

  localparam int unsigned MAX_CASES = 32768;
  localparam int unsigned TIMEOUT = 100000;
  localparam int unsigned LATENCY = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  always #1 clk = ~clk;

  string        outdir;
  int           errors = 0;
  int           stream_errors = 0;
  int           cases;
  int           out_file;
  logic  [31:0] stimulus          [MAX_CASES];

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic         in_valid;
  logic  [31:0] in_value;
  logic  [15:0] in_user;
  logic         out_valid;
  logic  [15:0] out_mant;
  logic  [ 5:0] out_shift;
  logic  [15:0] out_user;

  cdm_recip #(
      .USER_W(16)
  ) u_recip (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_valid(in_valid),
      .i_value(in_value),
      .i_user (in_user),
      .o_valid(out_valid),
      .o_mant (out_mant),
      .o_shift(out_shift),
      .o_user (out_user)
  );

  // ---------------------------------------------------------------------------
  // Output capture
  // ---------------------------------------------------------------------------
  int received = 0;
  int sent_cycle[MAX_CASES];
  int cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && out_valid) begin
      if (out_user != 16'(received)) begin
        $error("output %0d carries tag %0d", received, out_user);
        stream_errors <= stream_errors + 1;
      end
      if (cycle - sent_cycle[received] != LATENCY) begin
        $error("output %0d after %0d clocks", received, cycle - sent_cycle[received]);
        stream_errors <= stream_errors + 1;
      end
      $fwrite(out_file, "%0d %0d\n", out_mant, out_shift);
      received <= received + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // The exported latency must match the datasheet's
  initial begin
    if (cdm_recip_pkg::RECIP_LATENCY != LATENCY) begin
      $error("RECIP_LATENCY is %0d, the datasheet gives %0d", cdm_recip_pkg::RECIP_LATENCY,
             LATENCY);
      errors++;
    end
  end

  initial begin
    int count_file;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    count_file = $fopen({outdir, "/recip_count.txt"}, "r");
    if (count_file == 0 || $fscanf(count_file, "%d", cases) != 1) begin
      $fatal(1, "cannot read recip_count.txt");
    end
    $fclose(count_file);
    $readmemh({outdir, "/recip_in.hex"}, stimulus, 0, cases - 1);
    out_file = $fopen({outdir, "/recip_out.txt"}, "w");

    in_valid = 1'b0;
    in_value = '0;
    in_user  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // a value in flight at a flush must not come out
    in_valid <= 1'b1;
    in_value <= 32'd12345;
    in_user  <= 16'hFFFF;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (3) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    repeat (20) @(posedge clk);

    for (int index = 0; index < cases; index++) begin
      in_valid <= 1'b1;
      in_value <= stimulus[index];
      in_user  <= 16'(index);
      sent_cycle[index] = cycle + 1;
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);

    if (received != cases) begin
      $error("received %0d of %0d results", received, cases);
      errors++;
    end
    $fclose(out_file);
    if (errors == 0 && stream_errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
