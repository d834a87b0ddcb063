// =============================================================================
// tb.sv : CORDIC testbench, two widths at full throughput
// =============================================================================

module tb;

  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned CASES = 4000;
  localparam int unsigned TIMEOUT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string                     outdir;
  int                        errors = 0;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  logic                      in_valid;
  logic                      in_vector  [2];
  logic signed [       31:0] in_x       [2];
  logic signed [       31:0] in_y       [2];
  logic signed [ANGLE_W-1:0] in_angle   [2];
  int                        stim_vector[2] [CASES];
  int                        stim_x     [2] [CASES];
  int                        stim_y     [2] [CASES];
  int                        stim_angle [2] [CASES];

  // ---------------------------------------------------------------------------
  // Devices
  // ---------------------------------------------------------------------------
  logic                      out_valid  [2];
  logic signed [       20:0] out_x      [2];
  logic signed [       20:0] out_y      [2];
  logic signed [ANGLE_W-1:0] out_angle  [2];

  logic signed [       16:0] narrow_x;
  logic signed [       16:0] narrow_y;
  logic signed [       20:0] wide_x;
  logic signed [       20:0] wide_y;

  cdm_cordic #(
      .DATA_W (16),
      .ANGLE_W(ANGLE_W),
      .ITER   (16)
  ) u_narrow (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_flush (1'b0),
      .i_valid (in_valid),
      .i_vector(in_vector[0]),
      .i_x     (16'(in_x[0])),
      .i_y     (16'(in_y[0])),
      .i_angle (in_angle[0]),
      .i_tag   (1'b0),
      .o_valid (out_valid[0]),
      .o_x     (narrow_x),
      .o_y     (narrow_y),
      .o_angle (out_angle[0]),
      .o_tag   ()
  );

  cdm_cordic #(
      .DATA_W (20),
      .ANGLE_W(ANGLE_W),
      .ITER   (20)
  ) u_wide (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_flush (1'b0),
      .i_valid (in_valid),
      .i_vector(in_vector[1]),
      .i_x     (20'(in_x[1])),
      .i_y     (20'(in_y[1])),
      .i_angle (in_angle[1]),
      .i_tag   (1'b0),
      .o_valid (out_valid[1]),
      .o_x     (wide_x),
      .o_y     (wide_y),
      .o_angle (out_angle[1]),
      .o_tag   ()
  );

  assign out_x[0] = 21'(narrow_x);
  assign out_y[0] = 21'(narrow_y);
  assign out_x[1] = wide_x;
  assign out_y[1] = wide_y;

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  int result_file[2];
  int received   [2];

  initial begin
    int file;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    for (int unit = 0; unit < 2; unit++) begin
      file = $fopen($sformatf("%s/stim_%0d.txt", outdir, unit == 0 ? 16 : 20), "r");
      if (file == 0) $fatal(1, "tb: stimulus missing");
      for (int index = 0; index < CASES; index++) begin
        if ($fscanf(
                file,
                "%d %d %d %d",
                stim_vector[unit][index],
                stim_x[unit][index],
                stim_y[unit][index],
                stim_angle[unit][index]
            ) != 4)
          $fatal(1, "tb: short stimulus");
      end
      $fclose(file);
      result_file[unit] = $fopen($sformatf("%s/result_%0d.txt", outdir, unit == 0 ? 16 : 20), "w");
      received[unit] = 0;
    end

    in_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int index = 0; index < CASES; index++) begin
      in_valid <= 1'b1;
      for (int unit = 0; unit < 2; unit++) begin
        in_vector[unit] <= stim_vector[unit][index][0];
        in_x[unit]      <= stim_x[unit][index];
        in_y[unit]      <= stim_y[unit][index];
        in_angle[unit]  <= ANGLE_W'(stim_angle[unit][index]);
      end
      @(posedge clk);
    end
    in_valid <= 1'b0;
    wait (received[0] == CASES && received[1] == CASES);
    $fclose(result_file[0]);
    $fclose(result_file[1]);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Collect and check
  // ---------------------------------------------------------------------------
  for (genvar unit = 0; unit < 2; unit++) begin : g_collect
    always @(posedge clk) begin
      if (rst_n && out_valid[unit]) begin
        real expected_x;
        real expected_y;
        real expected_angle;
        real turns;
        real error;
        int  index;
        index = received[unit];
        $fwrite(result_file[unit], "%0d %0d %0d %0d\n", stim_vector[unit][index], out_x[unit],
                out_y[unit], out_angle[unit]);
        turns = real'(stim_angle[unit][index]) / 65536.0;
        if (stim_vector[unit][index] != 0) begin
          expected_x = $sqrt(real'(stim_x[unit][index]) ** 2 + real'(stim_y[unit][index]) ** 2);
          expected_y = 0.0;
        end else begin
          expected_x = stim_x[unit][index] * $cos(6.283185307179586 * turns) -
              stim_y[unit][index] * $sin(6.283185307179586 * turns);
          expected_y = stim_x[unit][index] * $sin(6.283185307179586 * turns) +
              stim_y[unit][index] * $cos(6.283185307179586 * turns);
        end
        error = $sqrt((real'(out_x[unit]) - expected_x) ** 2
                    + (stim_vector[unit][index] != 0 ? 0.0 : (real'(out_y[unit]) - expected_y) ** 2)
            );
        if (error > 2.5) begin
          $error("tb: width %0d case %0d error %f", unit == 0 ? 16 : 20, index, error);
          errors++;
        end
        if (stim_vector[unit][index] != 0 && expected_x > 4096.0) begin
          expected_angle = $atan2(real'(stim_y[unit][index]), real'(stim_x[unit][index])) /
              6.283185307179586 * 65536.0;
          error = real'(out_angle[unit]) - expected_angle;
          if (error > 32768.0) error -= 65536.0;
          if (error < -32768.0) error += 65536.0;
          if (error > 2.5 || error < -2.5) begin
            $error("tb: width %0d case %0d angle error %f", unit == 0 ? 16 : 20, index, error);
            errors++;
          end
        end
        received[unit]++;
      end
    end
  end

  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
