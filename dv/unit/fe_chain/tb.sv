// =============================================================================
// tb.sv : front-end chain testbench, ADC file in, baseband file out
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam longint FARROW_ONE = 64'sd1 << 30;

  logic                         clk;
  logic                         rst_n;
  logic                         flush;
  logic                         adc_valid;
  logic signed [     ADC_W-1:0] adc_data;
  bandwidth_e                   bandwidth;
  logic        [           3:0] dc_shift;
  logic        [          11:0] bb_target;
  mode_e                        nco_mode;
  logic signed [NCO_WORD_W-1:0] nco_word;
  logic                         nco_update;
  logic signed [SFO_WORD_W-1:0] sfo_word;
  logic                         sfo_update;
  logic        [AGC_GAIN_W-1:0] agc_gain;
  logic                         agc_update;
  logic                         bb_valid;
  cplx_t                        bb_data;
  fe_status_t                   status;

  string                        outdir;
  int                           config_file;
  int                           adc_file;
  int                           out_file;
  int                           failures;
  int                           configs;
  int                           cycle;
  int                           last_valid_cycle;
  int                           bb_count;
  int                           capture_start;
  int                           capture_length;
  int                           captured;
  int                           current;
  int                           adc_taken;
  int                           bb_taken;
  longint                       farrow_position;
  longint                       farrow_outputs;

  cdm_fe dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_adc_valid      (adc_valid),
      .i_adc_data       (adc_data),
      .i_bandwidth      (bandwidth),
      .i_agc_target     (12'd192),
      .i_agc_window_log2(4'd10),
      .i_agc_gain_shift (4'd2),
      .i_agc_lock_band  (8'd8),
      .i_agc_gain_init  (12'd1024),
      .i_agc_hold       (1'b1),
      .i_agc_restart    (flush),
      .i_dc_shift       (dc_shift),
      .i_bb_target      (bb_target),
      .i_nco_mode       (nco_mode),
      .i_nco_word       (nco_word),
      .i_nco_update     (nco_update),
      .i_sfo_word       (sfo_word),
      .i_sfo_update     (sfo_update),
      .i_window_start   (1'b0),
      .i_gain_hold      (1'b0),
      .i_bb_band        (8'h20),
      .i_bb_hyst        (8'h08),
      .i_tuner_band     (8'hC0),
      .o_agc_gain       (agc_gain),
      .o_agc_update     (agc_update),
      .o_bb_valid       (bb_valid),
      .o_bb_data        (bb_data),
      .o_status         (status)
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
    if (bb_valid && rst_n && !flush) begin
      if ($isunknown(bb_data)) begin
        $error("baseband sample %0d of case %0d is unknown", bb_count, current);
        failures++;
      end
      if (bb_count > 0 && cycle - last_valid_cycle < BB_SLOT) begin
        $error("baseband samples %0d clocks apart", cycle - last_valid_cycle);
        failures++;
      end
      last_valid_cycle <= cycle;
      if (bb_count >= capture_start && captured < capture_length) begin
        $fdisplay(out_file, "%0d %0d %0d", current, int'(bb_data.re), int'(bb_data.im));
        captured++;
      end
      bb_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Output count against the samples taken since reset or flush
  // ---------------------------------------------------------------------------
  // Farrow step in units of 2^-30 input samples, from the bandwidth in MHz
  function automatic longint farrow_step(input bandwidth_e code,
                                         input logic signed [SFO_WORD_W-1:0] word);
    real    megahertz;
    longint nominal;
    longint coarse;
    megahertz = real'(8 - int'(code));
    nominal   = longint'(2.0 ** 30 * 8.0 / megahertz);
    coarse    = longint'(2.0 ** 14 * 8.0 / megahertz);
    return nominal - ((coarse * longint'(word)) >>> 8);
  endfunction

  // Every second ADC sample gives a half-band output, the Farrow places its
  // outputs by the position rule and the channel filter keeps one in two, so
  // no baseband sample can leave ahead of the samples behind it.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      adc_taken       = 0;
      bb_taken        = 0;
      farrow_position = FARROW_ONE;
      farrow_outputs  = 0;
    end else begin
      if (adc_valid) begin
        adc_taken++;
        if (adc_taken % 2 == 0) begin
          farrow_position -= FARROW_ONE;
          while (farrow_position < FARROW_ONE) begin
            farrow_outputs++;
            farrow_position += farrow_step(bandwidth, sfo_word);
          end
        end
      end
      if (bb_valid) begin
        bb_taken++;
        if (longint'(bb_taken) > farrow_outputs / 2) begin
          $error("case %0d: baseband sample %0d after %0d ADC samples, at most %0d due", current,
                 bb_taken, adc_taken, farrow_outputs / 2);
          failures++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic run_case(input int index);
    int bw, sfo, nco, mode, shift, target, adc_count, skip, length, use_reset;
    int sample;
    void'($fscanf(
        config_file,
        "%d %d %d %d %d %d %d %d %d %d",
        bw,
        sfo,
        nco,
        mode,
        shift,
        target,
        adc_count,
        skip,
        length,
        use_reset
    ));
    current        = index;
    bandwidth      = bandwidth_e'(bw);
    sfo_word       = SFO_WORD_W'(sfo);
    nco_word       = NCO_WORD_W'(nco);
    nco_mode       = mode_e'(mode);
    dc_shift       = 4'(shift);
    bb_target      = 12'(target);
    capture_start  = skip;
    capture_length = length;
    captured       = 0;
    bb_count       = 0;
    // A case starts from a flush, or from a reset where the case asks for it,
    // in both cases right after the traffic of the case before
    @(negedge clk);
    if (use_reset != 0) begin
      rst_n = 1'b0;
    end else begin
      flush = 1'b1;
    end
    repeat (4) @(negedge clk);
    rst_n      = 1'b1;
    flush      = 1'b0;
    sfo_update = 1'b1;
    nco_update = 1'b1;
    @(negedge clk);
    sfo_update = 1'b0;
    nco_update = 1'b0;
    for (int n = 0; n < adc_count; n++) begin
      void'($fscanf(adc_file, "%d", sample));
      adc_valid = 1'b1;
      adc_data  = ADC_W'(sample);
      @(negedge clk);
      adc_valid = 1'b0;
      repeat (ADC_PERIOD - 1) @(negedge clk);
    end
    if (captured != capture_length) begin
      $error("case %0d captured %0d of %0d samples", index, captured, capture_length);
      failures++;
    end
  endtask

  initial begin
    failures   = 0;
    cycle      = 0;
    rst_n      = 1'b0;
    flush      = 1'b0;
    adc_valid  = 1'b0;
    adc_data   = '0;
    bandwidth  = BW_8MHZ;
    dc_shift   = 4'd10;
    bb_target  = 12'd2048;
    nco_mode   = MODE_2K;
    nco_word   = '0;
    nco_update = 1'b0;
    sfo_word   = '0;
    sfo_update = 1'b0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    config_file = $fopen({outdir, "/config.txt"}, "r");
    adc_file    = $fopen({outdir, "/adc.txt"}, "r");
    out_file    = $fopen({outdir, "/bb_out.txt"}, "w");
    if (config_file == 0 || adc_file == 0 || out_file == 0) begin
      $fatal(1, "cannot open the case files in %s", outdir);
    end
    void'($fscanf(config_file, "%d", configs));
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < configs; c++) begin
      run_case(c);
    end
    $fclose(out_file);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d failures", failures);
    end
    $finish;
  end

endmodule
