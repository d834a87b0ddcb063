// =============================================================================
// tb.sv : equalizer testbench, estimates in, data and TPS cells out
// =============================================================================

module tb;

  import cdm_pkg::*;

  localparam int unsigned MAX_BEATS = 32768;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  always #1 clk = ~clk;

  string               outdir;
  int                  errors = 0;
  int                  monitor_errors = 0;
  logic         [71:0] beats              [MAX_BEATS];
  int                  eq_file;
  int                  tps_file;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                est_valid = 1'b0;
  est_beat_t           est;
  desc_t               est_desc;
  logic                eq_valid;
  eq_beat_t            eq;
  desc_t               eq_desc;
  logic                tps_valid;
  tps_beat_t           tps;
  desc_t               tps_desc;
  cfg_rsp_t            cfg_rsp;
  meas_status_t        status;

  // The measurement is idle: no frame reference, no command, no bus request
  cdm_eqm u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_flush                (flush),
      .i_est_valid            (est_valid),
      .i_est                  (est),
      .i_est_desc             (est_desc),
      .i_ir_valid             (1'b0),
      .i_ir                   ('0),
      .i_ir_desc              ('0),
      .i_frame_ref            ('0),
      .i_mer_avg_log2         (4'd2),
      .i_mer_carrier_log2     (4'd4),
      .i_mer_decision_corr    (1'b1),
      .i_mer_corr_qpsk        (16'sd0),
      .i_mer_corr_16qam       (16'sd0),
      .i_mer_corr_64qam       (16'sd0),
      .i_est_noise_db         ('0),
      .i_est_noise_scale      ({4{16'h8000}}),
      .i_carrier_arm          (1'b0),
      .i_capture_start        (1'b0),
      .i_capture_kind         (2'd0),
      .i_capture_stride       (8'd1),
      .i_capture_start_carrier('0),
      .i_cfg_req              ('0),
      .o_cfg_rsp              (cfg_rsp),
      .o_eq_valid             (eq_valid),
      .o_eq                   (eq),
      .o_eq_desc              (eq_desc),
      .o_tps_valid            (tps_valid),
      .o_tps                  (tps),
      .o_tps_desc             (tps_desc),
      .o_status               (status)
  );

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int last_eq = -1000;
  int last_tps = -1000;
  int eq_count = 0;
  int tps_count = 0;
  int z_re;
  int z_im;
  int y_re;
  int y_im;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && eq_valid) begin
      if (cycle - last_eq < CARRIER_SLOT) begin
        $error("data cells %0d clocks apart", cycle - last_eq);
        monitor_errors <= monitor_errors + 1;
      end
      last_eq <= cycle;
      eq_count++;
      z_re = int'(eq.z.re);
      z_im = int'(eq.z.im);
      $fwrite(eq_file, "Q %0d %0d %0d %0d %0d %0d %0d\n", eq_desc.seq, eq_desc.est_valid, eq.first,
              eq.last, z_re, z_im, eq.csi);
    end
    if (rst_n && tps_valid) begin
      if (cycle - last_tps < CARRIER_SLOT) begin
        $error("TPS cells %0d clocks apart", cycle - last_tps);
        monitor_errors <= monitor_errors + 1;
      end
      last_tps <= cycle;
      tps_count++;
      y_re = int'(tps.y.re);
      y_im = int'(tps.y.im);
      $fwrite(tps_file, "T %0d %0d %0d %0d %0d\n", tps_desc.seq, tps.first, tps.last, y_re, y_im);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int symbol_file;
  int mode_8k;
  int count;
  int seq;
  int valid;
  int flush_before;
  int at = 0;
  int symbols = 0;

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    $readmemh({outdir, "/beats.hex"}, beats);
    symbol_file = $fopen({outdir, "/symbols.txt"}, "r");
    if (symbol_file == 0) begin
      $fatal(1, "cannot read symbols.txt");
    end
    eq_file  = $fopen({outdir, "/eq.txt"}, "w");
    tps_file = $fopen({outdir, "/tps.txt"}, "w");

    est      = '0;
    est_desc = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    while ($fscanf(
        symbol_file, "%d %d %d %d %d", mode_8k, count, seq, valid, flush_before
    ) == 5) begin
      if (flush_before != 0) begin
        repeat (100) @(posedge clk);
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        repeat (3) @(posedge clk);
      end
      for (int carrier = 0; carrier < count; carrier++) begin
        logic [71:0] word;
        word = beats[at+carrier];
        est_valid               <= 1'b1;
        est.first               <= (carrier == 0);
        est.last                <= (carrier == count - 1);
        est.carrier             <= CARRIER_W'(carrier);
        est.cell_type           <= cell_e'(word[65:64]);
        est.y.re                <= word[63:48];
        est.y.im                <= word[47:32];
        est.h.re                <= word[31:16];
        est.h.im                <= word[15:0];
        est_desc                <= '0;
        est_desc.mode           <= mode_e'(mode_8k);
        est_desc.guard          <= GUARD_1_4;
        est_desc.constellation  <= CONST_64QAM;
        est_desc.rate           <= RATE_2_3;
        est_desc.seq            <= SEQ_W'(seq);
        est_desc.pilot_phase_ok <= 1'b1;
        est_desc.est_valid      <= valid[0];
        @(posedge clk);
        est_valid <= 1'b0;
        repeat (CARRIER_SLOT - 1) @(posedge clk);
      end
      at += count;
      symbols++;
    end
    repeat (200) @(posedge clk);
    $fclose(eq_file);
    $fclose(tps_file);
    $display("symbols %0d, data cells %0d, TPS cells %0d", symbols, eq_count, tps_count);
    if (symbols == 0 || eq_count == 0 || tps_count == 0) begin
      $error("nothing came out");
      errors++;
    end
    if (errors == 0 && monitor_errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
