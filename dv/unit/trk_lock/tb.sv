// =============================================================================
// tb.sv : loop filter and lock detector over error sequences
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned ERROR_W = 20;
  localparam int unsigned OUT_W = 24;
  localparam int unsigned UPDATE_CLOCKS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  loop_cfg_t                 cfg;
  logic                      valid;
  logic                      hold;
  logic signed [ERROR_W-1:0] error;
  logic                      out_valid;
  logic signed [  OUT_W-1:0] out;
  logic signed [       31:0] error_seen;
  logic signed [       31:0] integ;
  logic                      lock;

  cdm_trk_loop #(
      .ERROR_W(ERROR_W),
      .OUT_W  (OUT_W)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_clear(1'b0),
      .i_hold(hold),
      .i_reacquire(1'b0),
      .i_cfg(cfg),
      .i_det('{acc_log2: 4'd0, window_log2: 4'd2}),
      .i_valid(valid),
      .i_error(error),
      .i_detect(error),
      .i_error_acc(error),
      .o_valid(out_valid),
      .o_out(out),
      .o_error(error_seen),
      .o_integ(integ),
      .o_lock(lock)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  string outdir;
  int    file;
  int    result_file;
  int    count;
  int    fields[9];
  int    value;
  int    held;
  int    inputs;
  int    outputs;
  int    errors;

  // One filter output per error taken
  always @(posedge clk) begin
    if (!rst_n) begin
      inputs  <= 0;
      outputs <= 0;
    end else begin
      inputs  <= inputs + int'(valid);
      outputs <= outputs + int'(out_valid);
    end
  end

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    file = $fopen({outdir, "/errors.txt"}, "r");
    if (file == 0) $fatal(1, "tb: errors.txt missing");
    for (int index = 0; index < 9; index++) void'($fscanf(file, "%d", fields[index]));
    cfg = '{
        acq_kp: 4'(fields[0]),
        acq_ki: 4'(fields[1]),
        acq_kr: 4'(fields[2]),
        trk_kp: 4'(fields[3]),
        trk_ki: 4'(fields[4]),
        trk_kr: 4'(fields[5]),
        lock_thr: 16'(fields[6]),
        lock_count: 8'(fields[7])
    };
    count = fields[8];
    result_file = $fopen({outdir, "/result.txt"}, "w");
    valid = 1'b0;
    hold = 1'b0;
    error = '0;
    errors = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int update = 0; update < count; update++) begin
      if ($fscanf(file, "%d %d", value, held) != 2) $fatal(1, "tb: short errors.txt");
      hold  <= held != 0;
      valid <= held == 0;
      error <= ERROR_W'(value);
      @(posedge clk);
      valid <= 1'b0;
      repeat (UPDATE_CLOCKS - 1) @(posedge clk);
      $fwrite(result_file, "%0d %0d %0d\n", lock, integ, int'(out));
      if (outputs != inputs) begin
        $error("tb: %0d outputs after %0d errors", outputs, inputs);
        errors++;
      end
    end
    $fclose(file);
    $fclose(result_file);
    $display("tb: %0d updates, %0d outputs", count, outputs);
    if (errors != 0) $fatal(1, "tb: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (100_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
