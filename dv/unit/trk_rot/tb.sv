// =============================================================================
// tb.sv : tracking rotator testbench, pre-pass and carrier pass
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned MAX_CARRIERS = 8192;
  localparam real TOLERANCE = 4.0;
  // Odd symbols are followed at once by the next pre-pass, so the carriers
  // still queued from a widened pass meet the next common phase.
  localparam int unsigned GAP_LONG = 500;
  localparam int unsigned GAP_SHORT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                         flush;
  logic                         bin_valid;
  bin_beat_t                    bin;
  desc_t                        bin_desc;
  logic                         win_valid;
  win_beat_t                    win;
  desc_t                        win_desc;
  logic                         cell_valid;
  cell_beat_t                   cell_out;
  desc_t                        cell_desc;
  mode_e                        nco_mode;
  logic signed [NCO_WORD_W-1:0] nco_word;
  logic                         nco_update;
  logic signed [SFO_WORD_W-1:0] sfo_word;
  logic                         sfo_update;

  cdm_trk u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_bb_valid     (1'b0),
      .i_bb_data      ('0),
      .i_timing_valid (1'b0),
      .i_timing_count ('0),
      .i_timing_mode  (MODE_2K),
      .i_timing_guard (GUARD_1_32),
      .i_frac_word    ('0),
      .i_int_valid    (1'b0),
      .i_int_word     ('0),
      .i_constellation(CONST_QPSK),
      .i_rate         (RATE_1_2),
      .i_bin_valid    (bin_valid),
      .i_bin          (bin),
      .i_bin_desc     (bin_desc),
      .i_ir_valid     (1'b0),
      .i_ir           ('0),
      .i_ir_desc      ('0),
      .i_car_cfg      ('0),
      .i_sam_cfg      ('0),
      .i_tim_cfg      ('0),
      .i_car_det      ('{acc_log2: 4'd0, window_log2: 4'd4}),
      .i_sam_det      ('{acc_log2: 4'd0, window_log2: 4'd4}),
      .i_dop_avg_log2 (4'd8),
      .i_tim_level    ('0),
      .i_tim_max_step ('0),
      .i_gain_step    (1'b0),
      .i_gain_ratio   ('0),
      .i_gain_inverse ('0),
      .i_tim_hold     ('0),
      .i_tim_forget   (8'd64),
      .o_win_valid    (win_valid),
      .o_win          (win),
      .o_win_desc     (win_desc),
      .o_cell_valid   (cell_valid),
      .o_cell         (cell_out),
      .o_cell_desc    (cell_desc),
      .o_nco_mode     (nco_mode),
      .o_nco_word     (nco_word),
      .o_nco_update   (nco_update),
      .o_sfo_word     (sfo_word),
      .o_sfo_update   (sfo_update),
      // verilator lint_off PINCONNECTEMPTY
      .o_extent       (),
      .o_status       ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Expected cells and output log
  // ---------------------------------------------------------------------------
  string outdir;
  int    errors = 0;
  int    result_file;
  int    symbols;
  int    carriers;
  int    received = 0;
  int    expected_file;
  int    phase_file;
  int    bend_file;
  int    cycle = 0;
  int    last_cell_cycle = -1;

  // Rotated carriers keep one carrier slot apart
  always @(posedge clk) begin
    cycle++;
    if (rst_n && cell_valid) begin
      if (last_cell_cycle >= 0 && cycle - last_cell_cycle < CARRIER_SLOT) begin
        $error("tb: cells %0d clocks apart", cycle - last_cell_cycle);
        errors++;
      end
      last_cell_cycle = cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cell_valid) begin
      real exp_fields[6];
      real error;
      int  symbol;
      int  carrier;
      int  out_re;
      int  out_im;
      out_re  = int'(signed'(cell_out.data.re));
      out_im  = int'(signed'(cell_out.data.im));
      symbol  = received / carriers;
      carrier = received % carriers;
      for (int field = 0; field < 6; field++) begin
        if ($fscanf(expected_file, "%f", exp_fields[field]) != 1)
          $fatal(1, "tb: short expected file");
      end
      $fwrite(result_file, "%0d %0d %0d %0d\n", symbol, int'(cell_out.carrier), out_re, out_im);
      // The accumulated common phase is internal until the carrier loop
      // exists, so it is probed here to check the pre-pass ramp.
      if (cell_out.first) $fwrite(phase_file, "%0d\n", u_dut.u_rot.phase_r);
      if (cell_out.first) $fwrite(bend_file, "%0d\n", cell_out.common_phase);
      if (cell_out.carrier != CARRIER_W'(carrier) || cell_out.first != (carrier == 0) ||
          cell_out.last != (carrier == carriers - 1)) begin
        $error("tb: symbol %0d beat %0d carrier %0d first %0d last %0d", symbol, carrier,
               cell_out.carrier, cell_out.first, cell_out.last);
        errors++;
      end
      if (cell_out.first && cell_desc.seq != SEQ_W'(symbol + 40)) begin
        $error("tb: symbol %0d descriptor seq %0d", symbol, cell_desc.seq);
        errors++;
      end
      error = $sqrt((real'(out_re) - exp_fields[2]) ** 2 + (real'(out_im) - exp_fields[3]) ** 2);
      if (error > TOLERANCE) begin
        $error("tb: symbol %0d carrier %0d error %f", symbol, carrier, error);
        errors++;
      end
      received++;
    end
  end

  // ---------------------------------------------------------------------------
  // Bin driver
  // ---------------------------------------------------------------------------
  initial begin
    int meta_file;
    int pre_file;
    int car_file;
    int fields[3];
    int bin_fields[3];

    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    meta_file     = $fopen({outdir, "/symbols.txt"}, "r");
    pre_file      = $fopen({outdir, "/prepass.txt"}, "r");
    car_file      = $fopen({outdir, "/carriers.txt"}, "r");
    expected_file = $fopen({outdir, "/expected.txt"}, "r");
    if (meta_file == 0 || pre_file == 0 || car_file == 0 || expected_file == 0)
      $fatal(1, "tb: input files missing");
    result_file = $fopen({outdir, "/result.txt"}, "w");
    phase_file  = $fopen({outdir, "/phase.txt"}, "w");
    bend_file   = $fopen({outdir, "/bend.txt"}, "w");
    void'($fscanf(meta_file, "%d %d", symbols, carriers));

    flush     = 1'b0;
    bin_valid = 1'b0;
    bin       = '0;
    bin_desc  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;

    for (int symbol = 0; symbol < symbols; symbol++) begin
      for (int field = 0; field < 3; field++) void'($fscanf(meta_file, "%d", fields[field]));
      bin_desc           <= '0;
      bin_desc.mode      <= MODE_2K;
      bin_desc.guard     <= GUARD_1_8;
      bin_desc.seq       <= SEQ_W'(symbol + 40);
      bin_desc.win_shift <= FFT_ADDR_W'(fields[2]);
      for (int index = 0; index < fields[1]; index++) begin
        void'($fscanf(pre_file, "%d %d %d", bin_fields[0], bin_fields[1], bin_fields[2]));
        bin_valid   <= 1'b1;
        bin.pass    <= PASS_PILOT;
        bin.first   <= index == 0;
        bin.last    <= index == fields[1] - 1;
        bin.carrier <= BIN_W'(bin_fields[0]);
        bin.data.re <= 16'(bin_fields[1]);
        bin.data.im <= 16'(bin_fields[2]);
        @(posedge clk);
        bin_valid <= 1'b0;
        @(posedge clk);
      end
      // The carrier pass starts right away, ahead of the common phase
      for (int index = 0; index < carriers; index++) begin
        void'($fscanf(car_file, "%d %d %d", bin_fields[0], bin_fields[1], bin_fields[2]));
        bin_valid   <= 1'b1;
        bin.pass    <= PASS_CARRIER;
        bin.first   <= index == 0;
        bin.last    <= index == carriers - 1;
        bin.carrier <= BIN_W'(bin_fields[0]);
        bin.data.re <= 16'(bin_fields[1]);
        bin.data.im <= 16'(bin_fields[2]);
        @(posedge clk);
        bin_valid <= 1'b0;
        repeat (CARRIER_SLOT - 1) @(posedge clk);
      end
      repeat ((symbol % 2 == 1) ? GAP_SHORT : GAP_LONG) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    if (received != symbols * carriers) begin
      $error("tb: %0d cells for %0d expected", received, symbols * carriers);
      errors++;
    end
    $fclose(result_file);
    $fclose(phase_file);
    $fclose(bend_file);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (5_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
