// =============================================================================
// tb.sv : tracking status of an idle unit through restarts
// =============================================================================

module tb;
  import cdm_pkg::*;

  // Clocks recorded after each reset or restart
  localparam int unsigned SETTLE = 200;
  localparam int unsigned PHASES = 6;
  localparam logic signed [NCO_WORD_W-1:0] FRAC_WORD = NCO_WORD_W'(24'sh01_2345);
  localparam logic signed [NCO_WORD_W-1:0] INT_WORD = NCO_WORD_W'(-24'sh03_0000);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                         flush;
  logic                         timing_valid;
  logic        [BB_COUNT_W-1:0] timing_count;
  mode_e                        timing_mode;
  guard_e                       timing_guard;
  logic signed [NCO_WORD_W-1:0] frac_word;
  logic                         int_valid;
  logic signed [NCO_WORD_W-1:0] int_word;
  logic                         win_valid;
  logic                         cell_valid;
  logic                         nco_update;
  trk_status_t                  status;

  cdm_trk u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_bb_valid       (1'b0),
      .i_bb_data        ('0),
      .i_timing_valid   (timing_valid),
      .i_timing_count   (timing_count),
      .i_timing_mode    (timing_mode),
      .i_timing_guard   (timing_guard),
      .i_frac_word      (frac_word),
      .i_int_valid      (int_valid),
      .i_int_word       (int_word),
      .i_constellation  (CONST_QPSK),
      .i_rate           (RATE_1_2),
      .i_bin_valid      (1'b0),
      .i_bin            ('0),
      .i_bin_desc       ('0),
      .i_ir_valid       (1'b0),
      .i_ir             ('0),
      .i_ir_desc        ('0),
      .i_car_cfg        ('0),
      .i_sam_cfg        ('0),
      .i_tim_cfg        ('0),
      .i_car_det        ('0),
      .i_sam_det        ('0),
      .i_dop_avg_log2   (4'd8),
      .i_tim_level      ('0),
      .i_tim_hold       ('0),
      .i_tim_max_step   (4'd15),
      .i_tim_forget     ('0),
      .i_tim_read_log2  ('0),
      .i_tim_read_margin('0),
      .i_centroid       ('0),
      .i_gain_step      (1'b0),
      .i_gain_ratio     ('0),
      .i_gain_inverse   ('0),
      .o_win_valid      (win_valid),
      // verilator lint_off PINCONNECTEMPTY
      .o_win            (),
      .o_win_desc       (),
      .o_cell_valid     (cell_valid),
      .o_cell           (),
      .o_cell_desc      (),
      .o_nco_mode       (),
      .o_nco_word       (),
      .o_nco_update     (nco_update),
      .o_sfo_word       (),
      .o_sfo_update     (),
      .o_extent         (),
      // verilator lint_on PINCONNECTEMPTY
      .o_status         (status)
  );

  // ---------------------------------------------------------------------------
  // Status check
  // ---------------------------------------------------------------------------
  // Reset, flush, a timing report and an integer word clear the loops, the
  // guard fit, the extent valid bit and the re-acquisition. Reset, flush and
  // a timing report set W to 0, and without samples no window ends, so W stays
  // there and no word goes to the front end. Reset and flush also clear the
  // rest of the extent.
  localparam int unsigned FIELDS = 20;

  int phase = -1;
  bit extent_cleared;
  int failed;
  int records[PHASES];
  int wrong[PHASES];

  always @(posedge clk) begin
    logic [FIELDS-1:0] fields_set;
    if (rst_n && phase >= 0) begin
      fields_set = {
        status.car_lock,
        status.sam_lock,
        status.tim_lock,
        status.tim_fit,
        status.reacquiring,
        status.car_error != 0,
        status.car_integ != 0,
        status.sam_error != 0,
        status.sam_integ != 0,
        status.tim_error != 0,
        status.tim_integ != 0,
        status.win_shift != 0,
        status.extent.valid,
        extent_cleared && status.extent != '0,
        status.nco_word != 0,
        status.sfo_word != 0,
        status.doppler_valid,
        win_valid,
        cell_valid,
        nco_update
      };
      records[phase]++;
      if (fields_set != '0) begin
        wrong[phase]++;
        $error("tb: phase %0d, status fields set %b (car_lock first, nco_update last)", phase,
               fields_set);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Restarts
  // ---------------------------------------------------------------------------
  task automatic settle(input int number, input bit whole_extent);
    phase          = number;
    extent_cleared = whole_extent;
    repeat (SETTLE) @(posedge clk);
  endtask

  task automatic report(input mode_e mode, input guard_e guard);
    timing_valid <= 1'b1;
    timing_count <= BB_COUNT_W'(1000);
    timing_mode  <= mode;
    timing_guard <= guard;
    frac_word    <= FRAC_WORD;
    @(posedge clk);
    timing_valid <= 1'b0;
  endtask

  initial begin
    flush        = 1'b0;
    timing_valid = 1'b0;
    timing_count = '0;
    timing_mode  = MODE_2K;
    timing_guard = GUARD_1_4;
    frac_word    = '0;
    int_valid    = 1'b0;
    int_word     = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset
    settle(0, 1);

    // Timing report
    report(MODE_2K, GUARD_1_4);
    settle(1, 0);

    // Integer word
    int_valid <= 1'b1;
    int_word  <= INT_WORD;
    @(posedge clk);
    int_valid <= 1'b0;
    settle(2, 0);

    // Flush
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    settle(3, 1);

    // Timing report in 8K
    report(MODE_8K, GUARD_1_32);
    settle(4, 0);

    // Second reset
    phase = -1;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    settle(5, 1);
    repeat (2) @(posedge clk);

    failed = 0;
    for (int number = 0; number < PHASES; number++) begin
      $display("METRIC phase %0d records %0d wrong %0d", number, records[number], wrong[number]);
      if (records[number] < SETTLE || wrong[number] != 0) failed++;
    end
    if (failed == 0) $display("TEST PASSED");
    else $error("tb: %0d phases failed", failed);
    $finish;
  end

endmodule
