// =============================================================================
// tb.sv : outer decoder on a transmitted bit stream
// =============================================================================

module tb;

  import cdm_pkg::*;

  localparam int unsigned MAX_BITS = 2_800_000;
  localparam int unsigned MAX_SEGMENTS = 32;
  localparam int unsigned BIT_SPACING = 4;
  localparam int unsigned FLUSH_BYTES = 20;
  localparam int unsigned DRAIN_CLOCKS = 40_000;
  localparam longint WATCHDOG = 16_000_000;

  localparam logic [7:0] FLAG_VALUE = 8'h01;
  localparam logic [7:0] FLAG_RESTART = 8'h02;
  localparam logic [7:0] FLAG_FLUSH = 8'h04;
  localparam logic [7:0] FLAG_STALL = 8'h08;
  localparam logic [7:0] FLAG_RESET = 8'h10;
  localparam logic [7:0] FLAG_ERASE = 8'h20;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                          flush;
  logic                          bit_valid;
  bit_beat_t                     bit_beat;
  logic          [          3:0] sync_confirm;
  logic          [          3:0] sync_other;
  logic          [          7:0] sync_hold;
  logic          [ED_SEED_W-1:0] ed_seed;
  logic                          tvalid;
  logic                          tready;
  logic          [          7:0] tdata;
  logic                          tlast;
  logic          [          1:0] tuser;
  outer_status_t                 status;

  cdm_outer u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_bit_valid   (bit_valid),
      .i_bit         (bit_beat),
      .i_sync_confirm(sync_confirm),
      .i_sync_other  (sync_other),
      .i_sync_hold   (sync_hold),
      .i_ed_seed     (ed_seed),
      .o_ts_tvalid   (tvalid),
      .i_ts_tready   (tready),
      .o_ts_tdata    (tdata),
      .o_ts_tlast    (tlast),
      .o_ts_tuser    (tuser),
      .o_status      (status)
  );

  // ---------------------------------------------------------------------------
  // Stimulus files
  // ---------------------------------------------------------------------------
  logic  [7:0] stim          [    MAX_BITS];
  int          bit_count;
  int          segment_count;
  int          config_bit    [MAX_SEGMENTS];
  int          config_confirm[MAX_SEGMENTS];
  int          config_other  [MAX_SEGMENTS];
  int          config_hold   [MAX_SEGMENTS];
  int          config_seed   [MAX_SEGMENTS];
  string       outdir;
  int          packets_fd;
  int          errors;
  bit          feeding_done;

  initial begin
    int fd;
    errors       = 0;
    feeding_done = 1'b0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "tb: +outdir is required");
    end
    fd = $fopen({outdir, "/stim_count.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb: cannot open stim_count.txt");
    end
    void'($fscanf(fd, "%d %d", bit_count, segment_count));
    $fclose(fd);
    if (bit_count <= 0 || bit_count > MAX_BITS || segment_count > MAX_SEGMENTS) begin
      $fatal(1, "tb: bad stimulus size %0d bits %0d segments", bit_count, segment_count);
    end
    $readmemh({outdir, "/stim.hex"}, stim, 0, bit_count - 1);
    fd = $fopen({outdir, "/config.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb: cannot open config.txt");
    end
    for (int s = 0; s < segment_count; s++) begin
      if ($fscanf(
              fd,
              "%h %h %h %h %h",
              config_bit[s],
              config_confirm[s],
              config_other[s],
              config_hold[s],
              config_seed[s]
          ) != 5) begin
        $fatal(1, "tb: config.txt line %0d unreadable", s);
      end
    end
    $fclose(fd);
    packets_fd = $fopen({outdir, "/packets.txt"}, "w");
    if (packets_fd == 0) begin
      $fatal(1, "tb: cannot write packets.txt");
    end
  end

  // ---------------------------------------------------------------------------
  // Sink
  // ---------------------------------------------------------------------------
  // stall holds tready low, forced_ready hands the flush sequence control
  bit         stall;
  bit         forced;
  bit         forced_ready;
  int         byte_index;
  int         packets_done;
  logic       packet_error;
  logic [7:0] packet_bytes [PACKET_BYTES];

  initial begin
    stall        = 1'b0;
    forced       = 1'b0;
    forced_ready = 1'b0;
    byte_index   = 0;
    packets_done = 0;
    packet_error = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else if (forced) begin
      tready <= forced_ready;
    end else if (stall) begin
      tready <= 1'b0;
    end else begin
      tready <= ($urandom_range(0, 9) < 6);
    end
  end

  // A reset drops a packet the sink has only partly taken
  always @(posedge clk) begin
    if (!rst_n) begin
      byte_index = 0;
    end else if (tvalid && tready) begin
      if (tuser[0] !== (byte_index == 0)) begin
        $error("tb: tuser[0] %0b on byte %0d", tuser[0], byte_index);
        errors++;
      end
      if (tlast !== (byte_index == PACKET_BYTES - 1)) begin
        $error("tb: tlast %0b on byte %0d", tlast, byte_index);
        errors++;
      end
      if (byte_index == 0) begin
        packet_error = tuser[1];
      end else if (tuser[1] !== packet_error) begin
        $error("tb: tuser[1] changed inside a packet at byte %0d", byte_index);
        errors++;
      end
      packet_bytes[byte_index] = tdata;
      if (byte_index == PACKET_BYTES - 1) begin
        $fwrite(packets_fd, "%0d ", packet_error);
        for (int b = 0; b < PACKET_BYTES; b++) begin
          $fwrite(packets_fd, "%02x", packet_bytes[b]);
        end
        $fwrite(packets_fd, "\n");
        byte_index = 0;
        packets_done++;
      end else begin
        byte_index++;
      end
    end
  end

  // AXI4-Stream rules
  property p_tvalid_held;
    @(posedge clk) disable iff (!rst_n) rst_n && tvalid && !tready |=> tvalid;
  endproperty
  a_tvalid_held :
  assert property (p_tvalid_held)
  else $error("tb: tvalid fell before tready");

  property p_payload_held;
    @(posedge clk) disable iff (!rst_n) rst_n && tvalid && !tready |=> $stable(
        {tdata, tlast, tuser}
    );
  endproperty
  a_payload_held :
  assert property (p_payload_held)
  else $error("tb: payload changed before tready");

  task automatic write_count(input string name, input int packets, input int bytes);
    int fd;
    fd = $fopen({outdir, "/", name}, "w");
    $fwrite(fd, "%0d %0d\n", packets, bytes);
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Bit feeder with the flush and reset sequences
  // ---------------------------------------------------------------------------
  initial begin
    int next_config;
    int flush_packets;
    int bus_bytes;
    rst_n        = 1'b0;
    flush        = 1'b0;
    bit_valid    = 1'b0;
    bit_beat     = '0;
    sync_confirm = 4'd3;
    sync_other   = 4'd3;
    sync_hold    = 8'h80;
    ed_seed      = 15'h00A9;
    next_config  = 0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);

    for (int i = 0; i < bit_count; i++) begin
      if ((stim[i] & FLAG_STALL) != 0) begin
        stall = 1'b1;
      end
      if ((stim[i] & (FLAG_FLUSH | FLAG_RESET)) != 0) begin
        // A packet must be on the bus: let some of its bytes go first
        while (!(tvalid && tuser[0])) begin
          @(posedge clk);
        end
        forced       = 1'b1;
        forced_ready = 1'b1;
        while (byte_index < FLUSH_BYTES) begin
          @(posedge clk);
        end
        forced_ready = 1'b0;
        repeat (2) @(posedge clk);
        flush_packets = packets_done;
        bus_bytes     = byte_index;
        if (bus_bytes == 0) begin
          $error("tb: no packet on the bus before the flush or reset");
          errors++;
        end
      end
      if ((stim[i] & FLAG_FLUSH) != 0) begin
        flush <= 1'b1;
        repeat (2) @(posedge clk);
        flush <= 1'b0;
        forced = 1'b0;
        stall  = 1'b0;
        write_count("flush.txt", flush_packets, bus_bytes);
        fork
          begin : bus_packet_completes
            int wait_clocks;
            wait_clocks = 0;
            while (packets_done == flush_packets && wait_clocks < 10_000) begin
              @(posedge clk);
              wait_clocks++;
            end
            if (packets_done == flush_packets) begin
              $error("tb: the packet on the bus did not complete after the flush");
              errors++;
            end
          end
        join_none
      end
      if ((stim[i] & FLAG_RESET) != 0) begin
        // Reset in mid-traffic, then this bit on the first clock after it
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
        forced = 1'b0;
        stall  = 1'b0;
        write_count("reset.txt", flush_packets, bus_bytes);
      end
      if (next_config < segment_count && config_bit[next_config] == i) begin
        sync_confirm <= 4'(config_confirm[next_config]);
        sync_other   <= 4'(config_other[next_config]);
        sync_hold    <= 8'(config_hold[next_config]);
        ed_seed      <= 15'(config_seed[next_config]);
        next_config++;
      end
      bit_valid           <= 1'b1;
      bit_beat.bit_value  <= (stim[i] & FLAG_VALUE) != 0;
      bit_beat.restart    <= (stim[i] & FLAG_RESTART) != 0;
      bit_beat.near_erase <= (stim[i] & FLAG_ERASE) != 0;
      @(posedge clk);
      bit_valid <= 1'b0;
      repeat (BIT_SPACING - 1) @(posedge clk);
      if ($urandom_range(0, 15) == 0) begin
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    end
    feeding_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Delivery status
  // ---------------------------------------------------------------------------
  // A packet decoded after the present lock needs at least its own bits
  // after the rise of sync, so delivering can never rise sooner.
  localparam longint MIN_DELIVERY_CLOCKS = 188 * 8 * BIT_SPACING;

  int unsigned delivery_starts = 0;
  logic        delivering_before = 1'b0;
  logic        sync_before = 1'b0;
  longint      clocks_since_sync = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      delivering_before <= 1'b0;
      sync_before       <= 1'b0;
      clocks_since_sync <= 0;
    end else begin
      if (status.delivering && !status.sync) begin
        $error("tb: delivering reported without sync");
        errors++;
      end
      if (status.delivering && !delivering_before) begin
        delivery_starts <= delivery_starts + 1;
        if ((status.sync && !sync_before) || clocks_since_sync < MIN_DELIVERY_CLOCKS) begin
          $error("tb: delivering rose %0d clocks after sync, before a packet of the lock",
                 (status.sync && !sync_before) ? 0 : clocks_since_sync);
          errors++;
        end
      end
      clocks_since_sync <= (status.sync && !sync_before) ? 1 : clocks_since_sync + 1;
      delivering_before <= status.delivering;
      sync_before       <= status.sync;
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    longint cycles;
    int     fd;
    cycles = 0;
    while (!feeding_done) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $fatal(1, "tb: watchdog after %0d packets", packets_done);
      end
    end
    repeat (DRAIN_CLOCKS) @(posedge clk);
    if (tvalid || byte_index != 0) begin
      $error("tb: partial packet left on the bus, %0d bytes", byte_index);
      errors++;
    end
    if (status.sync) begin
      $error("tb: sync still reported after the noise");
      errors++;
    end
    if (packets_done > 0 && delivery_starts == 0) begin
      $error("tb: %0d packets out and delivering never set", packets_done);
      errors++;
    end
    $display("METRIC delivery_starts %0d", delivery_starts);
    if (status.drop_count != 0) begin
      $error("tb: %0d packets dropped with a fast sink", status.drop_count);
      errors++;
    end
    fd = $fopen({outdir, "/status.txt"}, "w");
    $fwrite(fd, "%0d %0d %0d %0d %0d\n", status.packet_count, status.corrected_bytes,
            status.corrected_bits, status.uncorrectable, status.drop_count);
    $fclose(fd);
    $fclose(packets_fd);
    $display("METRIC packets_out %0d", packets_done);
    $display("METRIC clocks %0d", cycles + longint'(DRAIN_CLOCKS));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb: %0d protocol errors", errors);
    end
    $finish;
  end

endmodule
