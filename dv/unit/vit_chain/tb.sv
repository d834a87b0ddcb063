// =============================================================================
// tb.sv : demapper into decoder chain testbench
// =============================================================================

`timescale 1ns / 1ps

module tb;
  import cdm_pkg::*;

  localparam int unsigned BEAT_GAP = 32;
  localparam int unsigned SYMBOL_GAP = 1000;
  localparam int unsigned DRAIN_CLOCKS = 20_000;
  localparam int unsigned WATCHDOG = 1_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUTs
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        eq_valid = 1'b0;
  eq_beat_t    eq = '0;
  desc_t       eq_desc = '0;
  cfg_req_t    cfg_req = '0;
  cfg_rsp_t    cfg_rsp;
  logic        pair_valid;
  logic        pair_ready;
  pair_beat_t  pair;
  sdm_status_t sdm_status;
  logic        bit_valid;
  bit_beat_t   bit_out;
  vit_status_t vit_status;

  always #1.519 clk = !clk;

  cdm_sdm u_sdm (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (1'b0),
      .i_eq_valid  (eq_valid),
      .i_eq        (eq),
      .i_eq_desc   (eq_desc),
      .i_cfg_req   (cfg_req),
      .o_cfg_rsp   (cfg_rsp),
      .o_pair_valid(pair_valid),
      .i_pair_ready(pair_ready),
      .o_pair      (pair),
      .o_status    (sdm_status)
  );

  cdm_vit u_vit (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (1'b0),
      .i_pair_valid     (pair_valid),
      .o_pair_ready     (pair_ready),
      .i_pair           (pair),
      .i_ber_window_log2(5'd12),
      .o_bit_valid      (bit_valid),
      .o_bit            (bit_out),
      .o_status         (vit_status)
  );

  string           outdir;
  int              errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) $fatal(1, "tb: watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // Table load on the falling edge
  // ---------------------------------------------------------------------------
  task automatic load_table(input string name, input table_e table_id);
    int fd, value, addr;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "tb: cannot open %s", name);
    addr = 0;
    while ($fscanf(
        fd, "%h", value
    ) == 1) begin
      @(negedge clk);
      cfg_req.valid    = 1'b1;
      cfg_req.write    = 1'b1;
      cfg_req.table_id = table_id;
      cfg_req.addr     = TABLE_ADDR_W'(addr);
      cfg_req.wdata    = 32'(value);
      do @(negedge clk); while (!cfg_rsp.ready);
      cfg_req.valid = 1'b0;
      addr++;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Throughput and output
  // ---------------------------------------------------------------------------
  int              pairs_taken = 0;
  int              waiting_clocks = 0;
  int              bit_count = 0;
  int              bit_errors = 0;
  int              fd_expected;
  longint unsigned first_bit = 0;

  // Headroom inside the demapper, measured for the record only
  int              queue_peak = 0;
  int              bank_waits = 0;

  always @(posedge clk) begin
    if (rst_n && pair_valid && pair_ready) pairs_taken <= pairs_taken + 1;
    if (rst_n && int'(u_sdm.u_demap.u_queue.count_r) > queue_peak) begin
      queue_peak <= int'(u_sdm.u_demap.u_queue.count_r);
    end
    if (rst_n && !u_sdm.u_demap.queue_empty && u_sdm.u_demap.state_r == 0
        && !u_sdm.u_demap.queue_pop) begin
      bank_waits <= bank_waits + 1;
    end
  end

  always @(posedge clk) begin
    int expected;
    if (rst_n && bit_valid) begin
      if ($fscanf(fd_expected, "%d", expected) != 1) begin
        $error("tb: bit %0d beyond the expected stream", bit_count);
        errors++;
      end else if (bit_out.bit_value != expected[0]) begin
        if (bit_errors == 0) $error("tb: bit %0d decoded wrong", bit_count);
        bit_errors++;
      end
      if (bit_count == 0 && !bit_out.restart) begin
        $error("tb: first bit without restart");
        errors++;
      end
      bit_count <= bit_count + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int fd_summary, fd_beats, symbols, steps, decoded, re, im, csi, dummy;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "tb: +outdir= missing");
    fd_summary = $fopen({outdir, "/summary.txt"}, "r");
    if (fd_summary == 0) $fatal(1, "tb: run gen.py first");
    dummy = $fscanf(fd_summary, "%d %d %d", symbols, steps, decoded);
    $fclose(fd_summary);
    fd_expected = $fopen({outdir, "/expected_bits.txt"}, "r");
    fd_beats    = $fopen({outdir, "/beats.hex"}, "r");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    load_table("dv/tests/cases/hq_2k.hex", TABLE_HQ_2K);
    load_table("dv/tests/cases/perm_64qam.hex", TABLE_PERM_64QAM);
    @(posedge clk);

    for (int symbol = 0; symbol < symbols; symbol++) begin
      desc_t desc;
      desc               = '0;
      desc.mode          = MODE_2K;
      desc.constellation = CONST_64QAM;
      desc.rate          = RATE_7_8;
      desc.sym_idx       = SYM_IDX_W'(symbol);
      desc.seq           = SEQ_W'(symbol);
      desc.seq_break     = (symbol == 0);
      for (int k = 0; k < DATA_CELLS_2K; k++) begin
        if ($fscanf(fd_beats, "%h %h %h", re, im, csi) != 3) $fatal(1, "tb: short beat file");
        eq_valid <= 1'b1;
        eq.first <= (k == 0);
        eq.last  <= (k == DATA_CELLS_2K - 1);
        eq.z.re  <= sample_t'(re);
        eq.z.im  <= sample_t'(im);
        eq.csi   <= CSI_W'(csi);
        eq_desc  <= desc;
        @(posedge clk);
        eq_valid <= 1'b0;
        repeat (BEAT_GAP - 1) @(posedge clk);
      end
      repeat (SYMBOL_GAP) @(posedge clk);
    end
    repeat (DRAIN_CLOCKS) @(posedge clk);

    $display("tb: %0d pairs decoded, %0d bits, %0d bit errors", pairs_taken, bit_count, bit_errors);
    $display("tb: cell queue peak %0d of 4, %0d clocks waiting for a free bank", queue_peak,
             bank_waits);
    if (pairs_taken != steps) begin
      $error("tb: %0d pairs reached the decoder, expected %0d", pairs_taken, steps);
      errors++;
    end
    if (bit_count != decoded || bit_errors != 0) begin
      $error("tb: %0d bits with %0d errors, expected %0d error-free", bit_count, bit_errors,
             decoded);
      errors++;
    end
    if (vit_status.ber_errors != '0) begin
      $error("tb: re-encoder counted %0d channel errors on a clean channel", vit_status.ber_errors);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
