// =============================================================================
// tb.sv : loop re-acquisition and fit wait after a reading move
// =============================================================================

module tb;
  import cdm_pkg::*;
  import cdm_trk_pkg::*;

  localparam int unsigned ERROR_W = 20;
  localparam int unsigned OUT_W = 24;
  localparam int unsigned UPDATE_CLOCKS = 24;
  localparam int unsigned SLOT_CLOCKS = 16;
  localparam int unsigned FIT_CLOCK = 2;
  localparam int unsigned PROFILE_CLOCK = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  loop_cfg_t                 cfg;
  det_cfg_t                  det;
  logic                      valid;
  logic                      reacquire;
  logic signed [ERROR_W-1:0] error;
  logic                      out_valid;
  logic signed [  OUT_W-1:0] out;
  logic signed [       31:0] error_seen;
  logic signed [       31:0] integ;
  logic                      lock;
  logic                      reacquiring;

  cdm_trk_loop #(
      .ERROR_W(ERROR_W),
      .OUT_W  (OUT_W)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_clear(1'b0),
      .i_hold(1'b0),
      .i_reacquire(reacquire),
      .i_cfg(cfg),
      .i_det(det),
      .i_valid(valid),
      .i_error(error),
      .i_detect(error),
      .i_error_acc(error),
      .o_valid(out_valid),
      .o_out(out),
      .o_error(error_seen),
      .o_integ(integ),
      .o_lock(lock),
      .o_reacquiring(reacquiring)
  );

  // ---------------------------------------------------------------------------
  // Guard fit wait
  // ---------------------------------------------------------------------------
  logic clear;
  logic move;
  logic profile;
  logic fit;
  logic fit_reacquire;
  logic fit_waiting;

  cdm_trk_reacquire u_wait (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (clear),
      .i_move     (move),
      .i_profile  (profile),
      .i_fit      (fit),
      .o_reacquire(fit_reacquire),
      .o_waiting  (fit_waiting)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  string outdir;
  int    file;
  int    result_file;
  int    count;
  int    fields      [11];
  int    value;
  int    kind;
  int    delay;
  int    outputs;
  int    errors;
  int    slots;
  int    slot_move;
  int    slot_fit;
  int    slot_profile;
  int    slot_clear;
  int    pulses;

  always @(posedge clk) begin
    if (!rst_n) outputs <= 0;
    else outputs <= outputs + int'(out_valid);
  end

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    file = $fopen({outdir, "/errors.txt"}, "r");
    if (file == 0) $fatal(1, "tb: errors.txt missing");
    for (int index = 0; index < 11; index++) void'($fscanf(file, "%d", fields[index]));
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
    det = '{acc_log2: 4'(fields[8]), window_log2: 4'(fields[9])};
    count = fields[10];
    result_file = $fopen({outdir, "/result.txt"}, "w");
    valid = 1'b0;
    reacquire = 1'b0;
    error = '0;
    clear = 1'b0;
    move = 1'b0;
    profile = 1'b0;
    fit = 1'b1;
    errors = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // A pulse is given with the error of its row or a few clocks after it
    for (int update = 0; update < count; update++) begin
      if ($fscanf(file, "%d %d %d", value, kind, delay) != 3) $fatal(1, "tb: short errors.txt");
      for (int clock = 0; clock < UPDATE_CLOCKS; clock++) begin
        valid     <= clock == 0;
        error     <= ERROR_W'(value);
        reacquire <= (clock == delay) && (kind != 0);
        @(posedge clk);
      end
      valid     <= 1'b0;
      reacquire <= 1'b0;
      @(posedge clk);
      $fwrite(result_file, "%0d %0d %0d %0d\n", lock, integ, int'(out), reacquiring);
      if (outputs != update + 1) begin
        $error("tb: %0d outputs after %0d errors", outputs, update + 1);
        errors++;
      end
    end
    $fclose(file);
    $fclose(result_file);
    $display("tb: %0d updates, %0d outputs", count, outputs);

    // Each slot gives a move or a clear first, then the fit level, then a
    // profile that judges the fit
    file = $fopen({outdir, "/fit.txt"}, "r");
    if (file == 0) $fatal(1, "tb: fit.txt missing");
    if ($fscanf(file, "%d", slots) != 1) $fatal(1, "tb: empty fit.txt");
    result_file = $fopen({outdir, "/fit_result.txt"}, "w");
    for (int slot = 0; slot < slots; slot++) begin
      if ($fscanf(file, "%d %d %d %d", slot_move, slot_clear, slot_fit, slot_profile) != 4) begin
        $fatal(1, "tb: short fit.txt");
      end
      pulses = 0;
      for (int clock = 0; clock < SLOT_CLOCKS; clock++) begin
        move    <= (clock == 0) && (slot_move != 0);
        clear   <= (clock == 0) && (slot_clear != 0);
        profile <= (clock == PROFILE_CLOCK) && (slot_profile != 0);
        if (clock == FIT_CLOCK) fit <= slot_fit != 0;
        @(posedge clk);
        pulses += int'(fit_reacquire);
      end
      $fwrite(result_file, "%0d %0d\n", pulses, fit_waiting);
    end
    $fclose(file);
    $fclose(result_file);
    $display("tb: %0d fit slots", slots);
    if (errors != 0) $fatal(1, "tb: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (200_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
