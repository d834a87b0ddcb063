// =============================================================================
// tb.sv : Viterbi decoder testbench
// =============================================================================

`timescale 1ns / 1ps

module tb;
  import cdm_pkg::*;

  localparam int unsigned WATCHDOG = 1_000_000;
  localparam int unsigned DRAIN_CLOCKS = 4000;
  localparam int unsigned PAIRS_MAX = 131072;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              flush = 1'b0;
  logic              pair_valid;
  logic              pair_ready;
  pair_beat_t        pair;
  logic        [4:0] window_log2;
  logic              bit_valid;
  bit_beat_t         bit_out;
  vit_status_t       status;

  always #1.519 clk = !clk;

  cdm_vit dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_pair_valid     (pair_valid),
      .o_pair_ready     (pair_ready),
      .i_pair           (pair),
      .i_ber_window_log2(window_log2),
      .o_bit_valid      (bit_valid),
      .o_bit            (bit_out),
      .o_status         (status)
  );

  string           outdir;
  int              errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) $fatal(1, "tb: watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // Pair source, offering a pair on every clock
  // ---------------------------------------------------------------------------
  pair_beat_t      pairs            [PAIRS_MAX];
  logic            flush_before     [PAIRS_MAX];
  logic            paused = 1'b0;
  logic            flushed = 1'b0;
  int              measured = 0;
  int              pair_total;
  int              pair_index = 0;
  longint unsigned first_accept = 0;
  longint unsigned last_accept = 0;
  int              bad_spacing = 0;
  logic            running = 1'b0;

  assign pair_valid = running && !paused && (pair_index < pair_total)
                   && !(flush_before[pair_index < pair_total ? pair_index : 0] && !flushed);
  assign pair = pairs[pair_index<pair_total?pair_index : 0];

  // Spacing is measured over the pairs offered back to back before the flush
  always @(posedge clk) begin
    if (pair_valid && pair_ready) begin
      if (!flushed) begin
        if (pair_index == 0) begin
          first_accept <= cycle;
        end else if (cycle - last_accept != 4) begin
          bad_spacing <= bad_spacing + 1;
        end
        last_accept <= cycle;
        measured    <= measured + 1;
      end
      pair_index <= pair_index + 1;
    end
  end

  initial begin
    wait (running && pair_index < pair_total && flush_before[pair_index]);
    repeat (DRAIN_CLOCKS) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush   <= 1'b0;
    flushed <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Bit sink
  // ---------------------------------------------------------------------------
  int fd_expected;
  int fd_bits;
  int fd_ber;
  int bit_count = 0;
  int clean_errors = 0;
  int noisy_errors = 0;
  int restart_errors = 0;
  int near_errors = 0;

  longint unsigned first_bit = 0;

  always @(posedge clk) begin
    int restart, value, noisy, near;
    if (rst_n && bit_valid && bit_count == 0) first_bit <= cycle;
    if (rst_n && bit_valid) begin
      $fdisplay(fd_bits, "%0d %0d %0d", bit_out.restart, bit_out.bit_value, bit_out.near_erase);
      if ($fscanf(fd_expected, "%d %d %d %d", restart, value, noisy, near) != 4) begin
        $error("tb: bit %0d beyond the expected stream", bit_count);
        errors++;
      end else begin
        if (bit_out.restart != restart[0]) restart_errors++;
        if (bit_out.near_erase != near[0]) begin
          if (near_errors == 0) $error("tb: bit %0d near_erase %0d", bit_count, bit_out.near_erase);
          near_errors++;
        end
        if (bit_out.bit_value != value[0]) begin
          if (noisy != 0) begin
            noisy_errors++;
          end else begin
            if (clean_errors == 0) $error("tb: noiseless bit %0d decoded wrong", bit_count);
            clean_errors++;
          end
        end
      end
      bit_count <= bit_count + 1;
    end
    if (rst_n && status.ber_done) begin
      $fdisplay(fd_ber, "%0d %0d", status.ber_errors, status.ber_bits);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int fd, fd_summary, restart, soft_x, soft_y, erase_x, erase_y, expected_bits, log2, dummy;
    int flush_flag;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir= missing");
    fd_summary = $fopen({outdir, "/summary.txt"}, "r");
    if (fd_summary == 0) $fatal(1, "tb: run gen.py first");
    dummy = $fscanf(fd_summary, "%d %d %d", pair_total, expected_bits, log2);
    if (pair_total > PAIRS_MAX) $fatal(1, "tb: %0d pairs exceed the source array", pair_total);
    $fclose(fd_summary);
    window_log2 = 5'(log2);

    fd = $fopen({outdir, "/pairs.txt"}, "r");
    for (int index = 0; index < pair_total; index++) begin
      if ($fscanf(
              fd, "%d %d %d %d %d %d", restart, soft_x, soft_y, erase_x, erase_y, flush_flag
          ) != 6) begin
        $fatal(1, "tb: short pair file");
      end
      pairs[index].restart = restart[0];
      pairs[index].soft_x  = soft_t'(soft_x);
      pairs[index].soft_y  = soft_t'(soft_y);
      pairs[index].erase_x = erase_x[0];
      pairs[index].erase_y = erase_y[0];
      flush_before[index]  = flush_flag[0];
    end
    $fclose(fd);
    fd_expected = $fopen({outdir, "/expected_bits.txt"}, "r");
    fd_bits     = $fopen({outdir, "/bits_out.txt"}, "w");
    fd_ber      = $fopen({outdir, "/ber_out.txt"}, "w");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    running <= 1'b1;
    wait (pair_index == pair_total);
    repeat (DRAIN_CLOCKS) @(posedge clk);

    $display("tb: %0d pairs back to back in %0d clocks, %0.3f clocks per pair, %0d irregular gaps",
             measured, last_accept - first_accept,
             real'(last_accept - first_accept) / real'(measured - 1), bad_spacing);
    $display("tb: first bit %0d clocks after the first pair was taken", first_bit - first_accept);
    $display("tb: %0d bits, %0d noiseless errors, %0d noisy errors, %0d restart flag errors",
             bit_count, clean_errors, noisy_errors, restart_errors);
    $display("tb: %0d near_erase flag errors", near_errors);
    if (!flushed || bad_spacing != 0 || (last_accept - first_accept) != 4 * (longint'(measured) - 1)) begin
      $error("tb: the decoder did not take a pair every four clocks");
      errors++;
    end
    if (bit_count != expected_bits) begin
      $error("tb: %0d bits, expected %0d", bit_count, expected_bits);
      errors++;
    end
    if (clean_errors != 0 || restart_errors != 0 || near_errors != 0) begin
      $error("tb: noiseless errors %0d, restart errors %0d, near_erase errors %0d", clean_errors,
             restart_errors, near_errors);
      errors++;
    end
    $fclose(fd_bits);
    $fclose(fd_ber);
    $fclose(fd_expected);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
