// =============================================================================
// tb.sv : RS(204,188) decoder pipeline against reedsolo
// =============================================================================

module tb;

  import cdm_pkg::*;
  import cdm_outer_pkg::*;

  localparam int unsigned MAX_CODEWORDS = 1024;
  localparam int unsigned BYTE_SPACING = 8;
  localparam int unsigned WATCHDOG = 4_000_000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Pipeline under test
  // ---------------------------------------------------------------------------
  logic                           in_valid;
  logic       [              7:0] in_byte;
  logic                           in_first;
  logic                           in_group_start;
  logic                           ram_we;
  logic       [RS_RAM_ADDR_W-1:0] ram_waddr;
  logic       [              7:0] ram_wdata;
  logic                           ram_re;
  logic       [RS_RAM_ADDR_W-1:0] ram_raddr;
  logic       [              7:0] ram_rdata;
  logic                           syn_valid;
  rs_syn_t                        syn;
  logic                           key_valid;
  rs_key_t                        key;
  logic                           out_valid;
  logic       [              7:0] out_byte;
  logic                           out_first;
  logic                           out_last;
  logic                           out_error;
  logic                           out_group_start;
  logic                           result_valid;
  rs_result_t                     result;

  cdm_outer_rs_syn u_syn (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (1'b0),
      .i_valid      (in_valid),
      .i_byte       (in_byte),
      .i_first      (in_first),
      .i_byte_erase (1'b0),
      .i_group_start(in_group_start),
      .i_abort      (1'b0),
      .o_ram_we     (ram_we),
      .o_ram_waddr  (ram_waddr),
      .o_ram_wdata  (ram_wdata),
      .o_valid      (syn_valid),
      .o_syn        (syn)
  );

  cdm_ram_1r1w #(
      .DEPTH(RS_RAM_DEPTH),
      .WIDTH(8)
  ) u_ram (
      .i_clk  (clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  cdm_outer_rs_kes u_kes (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(1'b0),
      .i_valid(syn_valid),
      .i_syn  (syn),
      .o_valid(key_valid),
      .o_key  (key)
  );

  cdm_outer_rs_chien u_chien (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (1'b0),
      .i_valid       (key_valid),
      .i_key         (key),
      .o_ram_re      (ram_re),
      .o_ram_raddr   (ram_raddr),
      .i_ram_rdata   (ram_rdata),
      .o_valid       (out_valid),
      .o_byte        (out_byte),
      .o_first       (out_first),
      .o_last        (out_last),
      .o_error       (out_error),
      .o_group_start (out_group_start),
      .o_result_valid(result_valid),
      .o_result      (result)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and expected values
  // ---------------------------------------------------------------------------
  logic  [ 7:0] rx_bytes          [MAX_CODEWORDS * CODEWORD_BYTES];
  logic  [ 7:0] expected_bytes    [  MAX_CODEWORDS * PACKET_BYTES];
  logic  [11:0] expected_flags    [                 MAX_CODEWORDS];
  int           codewords;
  int           errors;
  int           results_seen;
  int           packets_seen;
  int           byte_index;
  int           group_starts_seen;
  string        outdir;

  initial begin
    int fd;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "tb: +outdir is required");
    end
    fd = $fopen({outdir, "/rs_count.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb: cannot open rs_count.txt");
    end
    void'($fscanf(fd, "%d", codewords));
    $fclose(fd);
    if (codewords <= 0 || codewords > MAX_CODEWORDS) begin
      $fatal(1, "tb: bad codeword count %0d", codewords);
    end
    $readmemh({outdir, "/rs_in.hex"}, rx_bytes, 0, codewords * CODEWORD_BYTES - 1);
    $readmemh({outdir, "/rs_expected.hex"}, expected_bytes, 0, codewords * PACKET_BYTES - 1);
    $readmemh({outdir, "/rs_flags.hex"}, expected_flags, 0, codewords - 1);
  end

  initial begin
    rst_n          = 1'b0;
    in_valid       = 1'b0;
    in_byte        = '0;
    in_first       = 1'b0;
    in_group_start = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    for (int c = 0; c < codewords; c++) begin
      for (int b = 0; b < CODEWORD_BYTES; b++) begin
        in_valid       <= 1'b1;
        in_byte        <= rx_bytes[c*CODEWORD_BYTES+b];
        in_first       <= (b == 0);
        in_group_start <= (b == 0) && (c % PACKETS_PER_GROUP == 0);
        @(posedge clk);
        in_valid <= 1'b0;
        in_first <= 1'b0;
        repeat (BYTE_SPACING - 1) @(posedge clk);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  initial begin
    results_seen      = 0;
    packets_seen      = 0;
    byte_index        = 0;
    errors            = 0;
    group_starts_seen = 0;
  end

  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      logic       fail;
      logic [3:0] count;
      logic [6:0] bits;
      {fail, count, bits} = expected_flags[results_seen];
      if (result.fail !== fail) begin
        $error("codeword %0d: decision %0b, reedsolo %0b", results_seen, result.fail, fail);
        errors++;
      end else if (!fail && (result.bytes !== count || result.bits !== bits)) begin
        $error("codeword %0d: corrected %0d bytes %0d bits, expected %0d and %0d", results_seen,
               result.bytes, result.bits, count, bits);
        errors++;
      end
      results_seen++;
    end

    if (rst_n && out_valid) begin
      logic [11:0] flags;
      flags = expected_flags[packets_seen];
      if (out_first !== (byte_index == 0) || out_last !== (byte_index == PACKET_BYTES - 1)) begin
        $error("codeword %0d byte %0d: first %0b last %0b", packets_seen, byte_index, out_first,
               out_last);
        errors++;
      end
      if (out_byte !== expected_bytes[packets_seen*PACKET_BYTES+byte_index]) begin
        $error("codeword %0d byte %0d: 0x%02x, expected 0x%02x", packets_seen, byte_index,
               out_byte, expected_bytes[packets_seen*PACKET_BYTES+byte_index]);
        errors++;
      end
      if (out_error !== flags[11]) begin
        $error("codeword %0d byte %0d: error flag %0b, expected %0b", packets_seen, byte_index,
               out_error, flags[11]);
        errors++;
      end
      if (out_first && out_group_start !== (packets_seen % PACKETS_PER_GROUP == 0)) begin
        $error("codeword %0d: group start %0b", packets_seen, out_group_start);
        errors++;
      end
      if (byte_index == PACKET_BYTES - 1) begin
        byte_index = 0;
        packets_seen++;
      end else begin
        byte_index++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    int cycles;
    cycles = 0;
    wait (rst_n);
    while (packets_seen < codewords || results_seen < codewords) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $fatal(1, "tb: watchdog, %0d of %0d codewords out", packets_seen, codewords);
      end
    end
    repeat (20) @(posedge clk);
    $display("METRIC rs_codewords %0d", codewords);
    $display("METRIC rs_mismatches %0d", errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
