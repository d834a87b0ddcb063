// =============================================================================
// tb.sv : demapper stream testbench
// =============================================================================

`timescale 1ns / 1ps

module tb;
  import cdm_pkg::*;

  localparam int unsigned BEAT_GAP = 32;
  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int unsigned DRAIN_CLOCKS = 60_000;
  localparam int unsigned FLUSH_WAIT = 8_000;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        flush = 1'b0;
  logic        eq_valid = 1'b0;
  eq_beat_t    eq = '0;
  desc_t       eq_desc = '0;
  cfg_req_t    cfg_req = '0;
  cfg_rsp_t    cfg_rsp;
  logic        pair_valid;
  logic        pair_ready;
  pair_beat_t  pair;
  sdm_status_t status;

  always #1.519 clk = !clk;

  cdm_sdm dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_eq_valid  (eq_valid),
      .i_eq        (eq),
      .i_eq_desc   (eq_desc),
      .i_cfg_req   (cfg_req),
      .o_cfg_rsp   (cfg_rsp),
      .o_pair_valid(pair_valid),
      .i_pair_ready(pair_ready),
      .o_pair      (pair),
      .o_status    (status)
  );

  string outdir;
  int    errors = 0;
  int    flushes = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) begin
      $fatal(1, "tb: watchdog expired at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration bus
  // ---------------------------------------------------------------------------
  int cfg_max_wait = 0;

  // The bus is driven and sampled on the falling edge to stay clear of the
  // registered ready
  task automatic cfg_access(input bit write, input int table_id, input int addr, input int wdata,
                            output int rdata);
    int wait_count = 0;
    @(negedge clk);
    cfg_req.valid    = 1'b1;
    cfg_req.write    = write;
    cfg_req.table_id = table_e'(table_id);
    cfg_req.addr     = TABLE_ADDR_W'(addr);
    cfg_req.wdata    = 32'(wdata);
    do begin
      @(negedge clk);
      wait_count++;
    end while (!cfg_rsp.ready);
    rdata         = int'(cfg_rsp.rdata);
    cfg_req.valid = 1'b0;
    if (wait_count > cfg_max_wait) cfg_max_wait = wait_count;
    if (wait_count > BANK_WAIT_MAX) begin
      $error("tb: bank answered after %0d clocks", wait_count);
      errors++;
    end
  endtask

  task automatic cfg_file(input string name, input bit paced);
    int fd, write, table_id, addr, value, rdata, count;
    fd = $fopen({outdir, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb: cannot open %s", name);
    count = 0;
    while ($fscanf(
        fd, "%d %d %d %d", write, table_id, addr, value
    ) == 4) begin
      cfg_access(write[0], table_id, addr, value, rdata);
      if (!write[0] && rdata != value) begin
        $error("tb: table %0d entry %0d read %0d, expected %0d", table_id, addr, rdata, value);
        errors++;
      end
      count++;
      if (paced) repeat (200) @(posedge clk);
    end
    $fclose(fd);
    $display("tb: %0d configuration accesses from %s", count, name);
  endtask

  // ---------------------------------------------------------------------------
  // Pair sink at the decoder's pace
  // ---------------------------------------------------------------------------
  int         pair_count = 0;
  int         soft_mismatch = 0;
  int         max_soft_error = 0;
  int         expected_total;
  int         fd_expected;
  int         fd_out;
  logic [1:0] ready_phase = '0;

  // The decoder takes a pair, then is busy for three clocks
  assign pair_ready = (ready_phase == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_phase <= '0;
    end else if (pair_valid && pair_ready) begin
      ready_phase <= 2'd1;
    end else if (ready_phase != 2'd0) begin
      ready_phase <= ready_phase + 1'b1;
    end
  end

  always @(posedge clk) begin
    int restart, soft_x, soft_y, erase_x, erase_y, difference, out_x, out_y;
    if (rst_n && pair_valid && pair_ready) begin
      out_x = int'(pair.soft_x);
      out_y = int'(pair.soft_y);
      $fdisplay(fd_out, "%0d %0d %0d %0d %0d", pair.restart, out_x, out_y, pair.erase_x,
                pair.erase_y);
      if ($fscanf(
              fd_expected, "%d %d %d %d %d", restart, soft_x, soft_y, erase_x, erase_y
          ) != 5) begin
        $error("tb: pair %0d beyond the expected stream", pair_count);
        errors++;
      end else begin
        if (pair.restart != restart[0] || pair.erase_x != erase_x[0] || pair.erase_y != erase_y[0]) begin
          if (errors < 20) begin
            $error("tb: pair %0d flags %0d%0d%0d, expected %0d%0d%0d", pair_count, pair.restart,
                   pair.erase_x, pair.erase_y, restart, erase_x, erase_y);
          end
          errors++;
        end
        difference = out_x - soft_x;
        if (difference < 0) difference = -difference;
        if (difference > max_soft_error) max_soft_error = difference;
        if (difference > 1) soft_mismatch++;
        difference = out_y - soft_y;
        if (difference < 0) difference = -difference;
        if (difference > max_soft_error) max_soft_error = difference;
        if (difference > 1) soft_mismatch++;
        if (soft_mismatch == 1 && difference > 1) begin
          $error("tb: pair %0d soft %0d %0d, expected %0d %0d", pair_count, out_x, out_y, soft_x,
                 soft_y);
        end
      end
      pair_count <= pair_count + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream driver
  // ---------------------------------------------------------------------------
  task automatic drive_stream();
    int fd_symbols, fd_beats, mode, constellation, rate, sym_idx, seq_break, count, flush_after;
    int last_flag, gap;
    int re, im, csi;
    int symbol = 0;
    fd_symbols = $fopen({outdir, "/symbols.txt"}, "r");
    fd_beats   = $fopen({outdir, "/beats.hex"}, "r");
    if (fd_symbols == 0 || fd_beats == 0) $fatal(1, "tb: cannot open the stimulus");
    while ($fscanf(
        fd_symbols,
        "%d %d %d %d %d %d %d %d %d",
        mode,
        constellation,
        rate,
        sym_idx,
        seq_break,
        count,
        flush_after,
        last_flag,
        gap
    ) == 9) begin
      desc_t desc;
      desc               = '0;
      desc.mode          = mode_e'(mode);
      desc.constellation = const_e'(constellation);
      desc.rate          = rate_e'(rate);
      desc.sym_idx       = SYM_IDX_W'(sym_idx);
      desc.seq_break     = seq_break[0];
      desc.seq           = SEQ_W'(symbol);
      for (int k = 0; k < count; k++) begin
        if ($fscanf(fd_beats, "%h %h %h", re, im, csi) != 3) $fatal(1, "tb: short beat file");
        eq_valid <= 1'b1;
        eq.first <= (k == 0);
        eq.last  <= (k == count - 1) && (last_flag != 0);
        eq.z.re  <= sample_t'(re);
        eq.z.im  <= sample_t'(im);
        eq.csi   <= CSI_W'(csi);
        eq_desc  <= desc;
        @(posedge clk);
        eq_valid <= 1'b0;
        repeat (BEAT_GAP - 1) @(posedge clk);
      end
      symbol++;
      repeat (gap) @(posedge clk);
      if (flush_after != 0) begin
        // Let the readout in progress drain, then drop the stored symbol
        repeat (FLUSH_WAIT) @(posedge clk);
        flush <= 1'b1;
        repeat (2) @(posedge clk);
        flush <= 1'b0;
        flushes++;
      end
    end
    $fclose(fd_symbols);
    $fclose(fd_beats);
    $display("tb: %0d symbols sent", symbol);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int fd_summary, symbols, erased_expected, dummy;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir= missing");
    fd_summary = $fopen({outdir, "/summary.txt"}, "r");
    if (fd_summary == 0) $fatal(1, "tb: run gen.py first");
    dummy = $fscanf(fd_summary, "%d %d %d", symbols, expected_total, erased_expected);
    $fclose(fd_summary);
    fd_expected = $fopen({outdir, "/expected_pairs.txt"}, "r");
    fd_out      = $fopen({outdir, "/pairs_out.txt"}, "w");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    cfg_file("cfg_load.txt", 1'b0);
    fork
      drive_stream();
      cfg_file("cfg_run.txt", 1'b1);
    join

    // Flush the last readout cells out of the buffers
    repeat (DRAIN_CLOCKS) @(posedge clk);

    if (pair_count != expected_total) begin
      $error("tb: %0d pairs, expected %0d", pair_count, expected_total);
      errors++;
    end
    if (soft_mismatch != 0) begin
      $error("tb: %0d soft values off by more than one LSB", soft_mismatch);
      errors++;
    end
    if (flushes != 1) begin
      $error("tb: %0d flushes, expected 1", flushes);
      errors++;
    end
    if (status.erased_count != COUNT_W'(erased_expected)) begin
      $error("tb: erased_count %0d, expected %0d", status.erased_count, erased_expected);
      errors++;
    end
    $display("tb: pairs %0d, max soft error %0d, erased symbols %0d, longest bank wait %0d",
             pair_count, max_soft_error, status.erased_count, cfg_max_wait);
    $fclose(fd_out);
    $fclose(fd_expected);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
