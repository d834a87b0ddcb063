// =============================================================================
// tb.sv : window generator and front-end word testbench
// =============================================================================

module tb;
  import cdm_pkg::*;

  localparam int unsigned SPACING = 8;
  localparam int unsigned MAX_BEATS = 65536;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                         flush;
  logic                         bb_valid;
  cplx_t                        bb_data;
  logic                         timing_valid;
  logic        [BB_COUNT_W-1:0] timing_count;
  mode_e                        timing_mode;
  guard_e                       timing_guard;
  logic signed [NCO_WORD_W-1:0] frac_word;
  logic                         int_valid;
  logic signed [NCO_WORD_W-1:0] int_word;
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
      .i_bb_valid     (bb_valid),
      .i_bb_data      (bb_data),
      .i_timing_valid (timing_valid),
      .i_timing_count (timing_count),
      .i_timing_mode  (timing_mode),
      .i_timing_guard (timing_guard),
      .i_frac_word    (frac_word),
      .i_int_valid    (int_valid),
      .i_int_word     (int_word),
      .i_constellation(CONST_64QAM),
      .i_rate         (RATE_3_4),
      .i_bin_valid    (1'b0),
      .i_bin          ('0),
      .i_bin_desc     ('0),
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
  // Expected beats and updates
  // ---------------------------------------------------------------------------
  string outdir;
  int    errors = 0;
  int    expected_beats;
  int    beat_fields[MAX_BEATS][6];
  int    expected_updates;
  int    update_fields[16][2];
  int    beats_seen = 0;
  int    windows_seen = 0;
  int    updates_seen = 0;
  int    sfo_updates = 0;

  always @(posedge clk) begin
    if (rst_n && win_valid) begin
      int count;
      count = {win.data.im, win.data.re};
      if (beats_seen >= expected_beats) begin
        $error("tb: extra window beat at count %0d", count);
        errors++;
      end else begin
        if (count != beat_fields[beats_seen][0] || win.first != beat_fields[beats_seen][1][0]) begin
          $error("tb: beat %0d count %0d first %0d, expected %0d %0d", beats_seen, count,
                 win.first, beat_fields[beats_seen][0], beat_fields[beats_seen][1]);
          errors++;
        end
        if (win_desc.mode != mode_e'(beat_fields[beats_seen][2][0]) ||
            win_desc.guard != guard_e'(beat_fields[beats_seen][3][1:0]) ||
            win_desc.seq != SEQ_W'(beat_fields[beats_seen][4]) ||
            win_desc.sym_idx != SYM_IDX_W'(beat_fields[beats_seen][4] % 4) ||
            win_desc.constellation != CONST_64QAM || win_desc.rate != RATE_3_4 ||
            win_desc.pilot_phase_ok || win_desc.frame_sync || win_desc.win_shift != '0 ||
            win_desc.est_valid) begin
          $error("tb: beat %0d descriptor %p", beats_seen, win_desc);
          errors++;
        end
        if (win.first && win_desc.seq_break != beat_fields[beats_seen][5][0]) begin
          $error("tb: window at %0d seq_break %0d", count, win_desc.seq_break);
          errors++;
        end
      end
      if (win.first) windows_seen++;
      beats_seen++;
    end
    if (rst_n && nco_update) begin
      if (updates_seen >= expected_updates || update_fields[updates_seen][0] != windows_seen - 1 ||
          nco_word != NCO_WORD_W'(update_fields[updates_seen][1])) begin
        $error("tb: NCO update %0d word %0d in window %0d", updates_seen, nco_word,
               windows_seen - 1);
        errors++;
      end
      updates_seen++;
    end
    if (win_valid && win.first && nco_mode != win_desc.mode) begin
      $error("tb: NCO mode %0d differs from the window mode", nco_mode);
      errors++;
    end
    if (rst_n && sfo_update) sfo_updates++;
    if (rst_n && sfo_word != '0) begin
      $error("tb: sampling word %0d", sfo_word);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    int file;
    int samples;
    int event_count;
    int event_fields[16][6];
    int next_event;
    int count;

    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir missing");
    file = $fopen({outdir, "/beats.txt"}, "r");
    if (file == 0) $fatal(1, "tb: beats.txt missing");
    void'($fscanf(file, "%d", expected_beats));
    for (int beat = 0; beat < expected_beats; beat++) begin
      for (int field = 0; field < 6; field++) void'($fscanf(file, "%d", beat_fields[beat][field]));
    end
    $fclose(file);
    file = $fopen({outdir, "/updates.txt"}, "r");
    if (file == 0) $fatal(1, "tb: updates.txt missing");
    void'($fscanf(file, "%d", expected_updates));
    for (int update = 0; update < expected_updates; update++) begin
      void'($fscanf(file, "%d %d", update_fields[update][0], update_fields[update][1]));
    end
    $fclose(file);
    file = $fopen({outdir, "/events.txt"}, "r");
    if (file == 0) $fatal(1, "tb: events.txt missing");
    void'($fscanf(file, "%d %d", samples, event_count));
    for (int index = 0; index < event_count; index++) begin
      for (int field = 0; field < 6; field++)
      void'($fscanf(file, "%d", event_fields[index][field]));
    end
    $fclose(file);

    flush        = 1'b0;
    bb_valid     = 1'b0;
    bb_data      = '0;
    timing_valid = 1'b0;
    timing_count = '0;
    timing_mode  = MODE_2K;
    timing_guard = GUARD_1_32;
    frac_word    = '0;
    int_valid    = 1'b0;
    int_word     = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    next_event = 0;
    count      = 0;
    for (int sample = 0; sample < samples; sample ++) begin
      if (next_event < event_count && event_fields[next_event][0] == sample) begin
        case (event_fields[next_event][1])
          0: begin
            timing_valid <= 1'b1;
            timing_count <= BB_COUNT_W'(event_fields[next_event][2]);
            timing_mode  <= mode_e'(event_fields[next_event][3][0]);
            timing_guard <= guard_e'(event_fields[next_event][4][1:0]);
            frac_word    <= NCO_WORD_W'(event_fields[next_event][5]);
          end
          1: begin
            int_valid <= 1'b1;
            int_word  <= NCO_WORD_W'(event_fields[next_event][2]);
          end
          default: begin
            flush <= 1'b1;
            count = 0;
          end
        endcase
        @(posedge clk);
        timing_valid <= 1'b0;
        int_valid    <= 1'b0;
        flush        <= 1'b0;
        @(posedge clk);
        next_event++;
      end
      bb_valid   <= 1'b1;
      bb_data.re <= 16'(count);
      bb_data.im <= 16'(count >> 16);
      @(posedge clk);
      bb_valid <= 1'b0;
      repeat (SPACING - 1) @(posedge clk);
      count++;
    end
    repeat (10) @(posedge clk);

    if (beats_seen != expected_beats) begin
      $error("tb: %0d window beats, expected %0d", beats_seen, expected_beats);
      errors++;
    end
    if (updates_seen != expected_updates) begin
      $error("tb: %0d NCO updates, expected %0d", updates_seen, expected_updates);
      errors++;
    end
    if (sfo_updates != 2) begin
      $error("tb: %0d sampling-word updates, expected one after reset and one after the flush",
             sfo_updates);
      errors++;
    end
    $display("tb: %0d beats in %0d windows, %0d NCO updates", beats_seen, windows_seen,
             updates_seen);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb: watchdog");
  end

endmodule
