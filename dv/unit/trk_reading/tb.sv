// =============================================================================
// tb.sv : reading of the profile period by the centroid
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned ERROR_W = 20;
  localparam int unsigned MAX_POINTS = 4096;
  localparam int unsigned DRAIN_CLOCKS = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                      clear;
  logic                      hold_in;
  logic                      accept;
  logic                      ir_valid;
  ir_beat_t                  ir;
  desc_t                     ir_desc;
  logic        [        7:0] level;
  logic        [        3:0] hold_count;
  logic        [        3:0] max_step;
  logic        [        7:0] forget;
  logic        [        3:0] read_log2;
  logic        [        7:0] read_margin;
  centroid_t                 centroid;
  centroid_t                 centroid_framed;
  reading_t                  reading;
  logic                      out_valid;
  logic                      usable;
  logic                      jump;
  logic                      fits;
  logic signed [ERROR_W-1:0] error;
  extent_t                   extent;
  logic        [  SEQ_W-1:0] seq;

  cdm_trk_centroid u_centroid (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_clear   (clear),
      .i_ir_valid(ir_valid),
      .i_ir_first(ir.first),
      .i_ir_mode (ir_desc.mode),
      .i_ir_shift(ir_desc.win_shift),
      .i_centroid(centroid),
      .o_centroid(centroid_framed)
  );

  cdm_trk_profile #(
      .ERROR_W(ERROR_W)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_hold      (hold_in),
      .i_ir_valid  (ir_valid),
      .i_ir        (ir),
      .i_ir_desc   (ir_desc),
      .i_level     (level),
      .i_hold_count(hold_count),
      .i_accept    (accept),
      .i_max_step  (max_step),
      .i_forget    (forget),
      .i_read_log2 (read_log2),
      .i_read_margin(read_margin),
      .i_centroid  (centroid_framed),
      .o_reading   (reading),
      .o_valid     (out_valid),
      .o_usable    (usable),
      .o_jump      (jump),
      .o_fits      (fits),
      .o_error     (error),
      .o_extent    (extent),
      .o_seq       (seq)
  );

  // ---------------------------------------------------------------------------
  // Range start of each profile
  // ---------------------------------------------------------------------------
  // Taken at the last scanned tap, before the profile's own anchor decision.
  int range_start;

  always @(posedge clk) begin
    if (u_dut.scan_valid && u_dut.scan_last) range_start = int'(u_dut.range_start);
  end

  // ---------------------------------------------------------------------------
  // Profiles
  // ---------------------------------------------------------------------------
  string outdir;
  int    spec_file;
  int    result_file;
  int    tap_re      [MAX_POINTS];
  int    tap_im      [MAX_POINTS];
  int    results = 0;
  int    sent = 0;

  task automatic send_profile(input int points, input int shift, input mode_e mode,
                              input guard_e guard, input int number);
    ir_desc           <= '0;
    ir_desc.mode      <= mode;
    ir_desc.guard     <= guard;
    ir_desc.seq       <= SEQ_W'(number);
    ir_desc.win_shift <= FFT_ADDR_W'(shift);
    for (int tap = 0; tap < points; tap++) begin
      ir_valid   <= 1'b1;
      ir.first   <= tap == 0;
      ir.last    <= tap == points - 1;
      ir.tap     <= IR_ADDR_W'(tap);
      ir.data.re <= 16'(tap_re[tap]);
      ir.data.im <= 16'(tap_im[tap]);
      @(posedge clk);
      ir_valid <= 1'b0;
      @(posedge clk);
    end
    sent++;
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      $fwrite(result_file, "%0d %0d %0d %0d %0d %0d %0d\n", results, range_start, usable,
              int'(u_dut.select_first_r), int'(u_dut.select_last_r), int'(reading.moves),
              int'(extent.reread));
      results++;
    end
  end

  initial begin
    int scenarios;
    int fields   [4];
    int read_fields[2];
    int mode_code;
    int guard_code;
    int count;
    int points;
    int shift;
    int clear_flag;
    int hold_flag;
    int accept_flag;
    int centroid_flag;
    int centroid_value;
    int centroid_shift;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    spec_file = $fopen({outdir, "/profiles.txt"}, "r");
    if (spec_file == 0) $fatal(1, "tb: profiles.txt missing");
    result_file = $fopen({outdir, "/result.txt"}, "w");
    if ($fscanf(spec_file, "%d %d %d %d %d %d", fields[0], fields[1], fields[2], fields[3],
                read_fields[0], read_fields[1]) != 6)
      $fatal(1, "tb: short header");
    read_log2   = 4'(read_fields[0]);
    read_margin = 8'(read_fields[1]);
    centroid    = '0;
    scenarios  = fields[0];
    level      = 8'(fields[1]);
    hold_count = 4'(fields[2]);
    max_step   = 4'(fields[3]);
    forget     = 8'd64;
    clear      = 1'b0;
    hold_in    = 1'b0;
    accept     = 1'b1;
    ir_valid   = 1'b0;
    ir         = '0;
    ir_desc    = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int number = 0; number < scenarios; number++) begin
      if ($fscanf(spec_file, "%d %d %d %d", mode_code, guard_code, fields[0], count) != 4)
        $fatal(1, "tb: short scenario line");
      points = (mode_code == 1) ? 4096 : 1024;
      forget <= 8'(fields[0]);
      clear  <= 1'b1;
      repeat (4) @(posedge clk);
      clear <= 1'b0;
      repeat (4) @(posedge clk);
      for (int profile = 0; profile < count; profile++) begin
        if ($fscanf(spec_file, "%d %d %d %d %d %d %d", shift, clear_flag, hold_flag, accept_flag,
                    centroid_flag, centroid_value, centroid_shift) != 7)
          $fatal(1, "tb: short profile line");
        for (int tap = 0; tap < points; tap++) begin
          if ($fscanf(spec_file, "%d %d", tap_re[tap], tap_im[tap]) != 2)
            $fatal(1, "tb: short tap line");
        end
        if (clear_flag != 0) begin
          clear <= 1'b1;
          repeat (4) @(posedge clk);
          clear <= 1'b0;
          @(posedge clk);
        end
        hold_in <= hold_flag != 0;
        accept  <= accept_flag != 0;
        @(posedge clk);
        // The centroid of the symbols gathered so far arrives before this profile
        if (centroid_flag != 0) begin
          centroid.valid <= 1'b1;
          centroid.value <= (FFT_ADDR_W + 1)'(centroid_value);
          centroid.shift <= (FFT_ADDR_W + 1)'(centroid_shift);
          @(posedge clk);
          centroid.valid <= 1'b0;
        end
        send_profile(points, shift, mode_e'(mode_code[0]), guard_e'(guard_code[1:0]), profile);
        repeat (DRAIN_CLOCKS) @(posedge clk);
        if (results != sent) $fatal(1, "tb: profile %0d gave %0d results", sent, results);
      end
    end

    $fclose(spec_file);
    $fclose(result_file);
    $display("tb: %0d profiles", sent);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (30_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
