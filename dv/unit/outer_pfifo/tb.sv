// =============================================================================
// tb.sv : packet FIFO under backpressure, overflow, flush and reset
// =============================================================================

module tb;

  import cdm_pkg::*;
  import cdm_outer_pkg::*;

  localparam longint WATCHDOG = 3_000_000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic       flush;
  logic       in_valid;
  logic [7:0] in_byte;
  logic       in_first;
  logic       in_last;
  logic       in_error;
  logic       tvalid;
  logic       tready;
  logic [7:0] tdata;
  logic       tlast;
  logic [1:0] tuser;
  logic       drop_pulse;

  cdm_outer_pfifo u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_valid     (in_valid),
      .i_byte      (in_byte),
      .i_first     (in_first),
      .i_last      (in_last),
      .i_error     (in_error),
      .o_ts_tvalid (tvalid),
      .i_ts_tready (tready),
      .o_ts_tdata  (tdata),
      .o_ts_tlast  (tlast),
      .o_ts_tuser  (tuser),
      .o_drop_pulse(drop_pulse)
  );

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  // A packet is admitted when fewer than 16 packets are stored at its first
  // byte, counting the one being read until its last byte is taken. A flush
  // loses only the packet being written, and a reset loses every packet.
  typedef struct {
    int   number;
    logic error;
  } packet_t;

  packet_t       expected_q          [           $];
  int            stored_model;
  bit            writing_model;
  int            drops_model;
  int            drops_seen;
  int            flush_clocks;
  int            flush_clocks_stored;
  int            flush_releases;
  int            flush_lost;
  int            delivered;
  int            errors;
  int            sequence_number;
  int            ready_percent;
  bit            sink_hold;
  bit            random_flush;
  int            byte_index;
  logic          packet_error;
  logic    [7:0] packet_bytes        [PACKET_BYTES];

  function automatic logic [7:0] payload(int number, int index);
    if (index == 0) return 8'h47;
    if (index <= 4) return 8'((number >> (8 * (4 - index))) & 255);
    return 8'((number * 31 + index * 7) & 255);
  endfunction

  initial begin
    stored_model        = 0;
    writing_model       = 1'b0;
    drops_model         = 0;
    drops_seen          = 0;
    flush_clocks        = 0;
    flush_clocks_stored = 0;
    flush_releases      = 0;
    flush_lost          = 0;
    delivered           = 0;
    errors              = 0;
    sequence_number     = 0;
    ready_percent       = 60;
    sink_hold           = 1'b1;
    byte_index          = 0;
  end

  // Admission, flush and drop pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_q.delete();
      stored_model  = 0;
      writing_model = 1'b0;
    end else if (flush) begin
      flush_clocks++;
      if (stored_model > 1) begin
        flush_clocks_stored++;
      end
      if (writing_model) begin
        void'(expected_q.pop_back());
        writing_model = 1'b0;
        flush_lost++;
      end
      if (tvalid && tready && tlast) begin
        stored_model--;
        flush_releases++;
      end
    end else begin
      if (in_valid && in_first) begin
        writing_model = (stored_model < PFIFO_PACKETS);
        if (writing_model) begin
          expected_q.push_back('{number: sequence_number, error: in_error});
        end else begin
          drops_model++;
        end
      end
      if (in_valid && in_last && writing_model) begin
        stored_model++;
        writing_model = 1'b0;
      end
      if (tvalid && tready && tlast) begin
        stored_model--;
      end
    end
    if (rst_n && drop_pulse) begin
      drops_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Sink
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else if (sink_hold) begin
      tready <= 1'b0;
    end else begin
      tready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      byte_index = 0;
    end else if (tvalid && tready) begin
      if (byte_index == 0) begin
        packet_error = tuser[1];
        if (!tuser[0]) begin
          $error("tb: first byte without tuser[0]");
          errors++;
        end
      end else begin
        if (tuser[0]) begin
          $error("tb: tuser[0] on byte %0d", byte_index);
          errors++;
        end
        if (tuser[1] !== packet_error) begin
          $error("tb: tuser[1] changed inside a packet");
          errors++;
        end
      end
      if (tlast !== (byte_index == PACKET_BYTES - 1)) begin
        $error("tb: tlast %0b on byte %0d", tlast, byte_index);
        errors++;
      end
      packet_bytes[byte_index] = tdata;
      if (byte_index == PACKET_BYTES - 1) begin
        packet_t want;
        if (expected_q.size() == 0) begin
          $error("tb: packet delivered that was never admitted");
          errors++;
        end else begin
          want = expected_q.pop_front();
          for (int b = 0; b < PACKET_BYTES; b++) begin
            if (packet_bytes[b] !== payload(want.number, b)) begin
              $error("tb: packet %0d byte %0d is 0x%02x", want.number, b, packet_bytes[b]);
              errors++;
              break;
            end
          end
          if (packet_error !== want.error) begin
            $error("tb: packet %0d error flag %0b", want.number, packet_error);
            errors++;
          end
        end
        delivered++;
        byte_index = 0;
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

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------
  // One process drives the inputs from a queue of clocks, so back-to-back
  // bytes need no same-step reassignment.
  typedef struct {
    logic       valid;
    logic [7:0] data;
    logic       first;
    logic       last;
    logic       error;
  } beat_t;

  beat_t drive_q[$];

  always @(posedge clk) begin
    beat_t beat;
    if (drive_q.size() > 0) begin
      beat = drive_q.pop_front();
    end else begin
      beat = '{valid: 1'b0, data: 8'h00, first: 1'b0, last: 1'b0, error: 1'b0};
    end
    in_valid <= beat.valid;
    in_byte  <= beat.data;
    in_first <= beat.first;
    in_last  <= beat.last;
    in_error <= beat.error;
  end

  task automatic push_bytes(input int number, input int from, input int to, input int gap,
                            input logic error);
    for (int b = from; b < to; b++) begin
      drive_q.push_back('{valid: 1'b1, data: payload(number, b), first: (b == 0),
                        last: (b == PACKET_BYTES - 1), error: error});
      for (int g = 0; g < gap; g++) begin
        drive_q.push_back('{valid: 1'b0, data: 8'h00, first: 1'b0, last: 1'b0, error: 1'b0});
      end
    end
  endtask

  // Returns once the last byte is on the inputs
  task automatic write_packet(input int gap, input int stop_after);
    push_bytes(sequence_number, 0, stop_after, gap, ($urandom_range(0, 3) == 0));
    while (drive_q.size() > 0) begin
      @(posedge clk);
    end
    if (stop_after == PACKET_BYTES) begin
      sequence_number++;
    end
  endtask

  // The model's queue right after a flush, checked before the sink drains it
  task automatic expect_kept(input int packets);
    if (expected_q.size() != packets) begin
      $error("tb: model keeps %0d packets after the flush, scenario needs %0d", expected_q.size(),
             packets);
      errors++;
    end
  endtask

  task automatic expect_delivered(input int start, input int packets);
    if (delivered - start != packets) begin
      $error("tb: %0d packets delivered after the flush, expected %0d", delivered - start, packets);
      errors++;
    end
  endtask

  task automatic wait_drained();
    int clocks;
    clocks = 0;
    while ((expected_q.size() != 0 || tvalid) && clocks < 200_000) begin
      @(posedge clk);
      clocks++;
    end
    if (expected_q.size() != 0 || tvalid) begin
      $error("tb: FIFO did not drain, %0d packets left", expected_q.size());
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int drops_before;
    int delivered_before;
    rst_n = 1'b0;
    flush = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Random backpressure, the sink slower than the writer at times
    sink_hold = 1'b0;
    for (int p = 0; p < 120; p++) begin
      ready_percent = (p / 30) % 2 == 0 ? 70 : 3;
      write_packet($urandom_range(0, 2), PACKET_BYTES);
      repeat ($urandom_range(0, 300)) @(posedge clk);
    end
    wait_drained();
    $display("METRIC backpressure_drops %0d", drops_seen);

    // Overflow with the sink stopped: 16 kept, 4 dropped whole
    drops_before = drops_seen;
    sink_hold = 1'b1;
    for (int p = 0; p < 20; p++) begin
      write_packet(0, PACKET_BYTES);
    end
    repeat (10) @(posedge clk);
    if (drops_seen - drops_before != 4) begin
      $error("tb: %0d packets dropped at overflow, expected 4", drops_seen - drops_before);
      errors++;
    end
    sink_hold     = 1'b0;
    ready_percent = 50;
    wait_drained();

    // Flush with one packet on the bus, four more stored and one half written
    sink_hold = 1'b1;
    for (int p = 0; p < 5; p++) begin
      write_packet(0, PACKET_BYTES);
    end
    sink_hold     = 1'b0;
    ready_percent = 100;
    while (byte_index < 50) @(posedge clk);
    sink_hold = 1'b1;
    write_packet(0, 100);
    delivered_before = delivered;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    // The rest of the broken packet must be ignored
    push_bytes(sequence_number, 100, PACKET_BYTES, 0, 1'b0);
    while (drive_q.size() > 0) begin
      @(posedge clk);
    end
    sequence_number++;
    expect_kept(5);
    sink_hold     = 1'b0;
    ready_percent = 40;
    write_packet(1, PACKET_BYTES);
    write_packet(0, PACKET_BYTES);
    wait_drained();
    expect_delivered(delivered_before, 7);

    // Flush with nothing on the bus and a packet half written
    sink_hold = 1'b1;
    write_packet(0, 60);
    flush <= 1'b1;
    repeat (3) @(posedge clk);
    flush <= 1'b0;
    sequence_number++;
    expect_kept(0);
    repeat (20) @(posedge clk);
    if (tvalid) begin
      $error("tb: a flushed partial packet reached the bus");
      errors++;
    end
    sink_hold = 1'b0;
    write_packet(0, PACKET_BYTES);
    wait_drained();

    // Flush of a full FIFO while the sink keeps taking bytes and a dropped
    // packet is offered
    sink_hold = 1'b1;
    for (int p = 0; p < 16; p++) begin
      write_packet(0, PACKET_BYTES);
    end
    delivered_before = delivered;
    drops_before     = drops_seen;
    push_bytes(sequence_number, 0, 30, 0, 1'b0);
    sequence_number++;
    repeat (40) @(posedge clk);
    sink_hold     = 1'b0;
    ready_percent = 100;
    flush <= 1'b1;
    repeat (400) @(posedge clk);
    flush <= 1'b0;
    if (drops_seen - drops_before != 1) begin
      $error("tb: %0d drops at the full FIFO, expected 1", drops_seen - drops_before);
      errors++;
    end
    ready_percent = 50;
    write_packet(0, PACKET_BYTES);
    wait_drained();
    expect_delivered(delivered_before, 17);

    // Random flushes of 1 to 4 clocks under random backpressure
    random_flush = 1'b1;
    fork
      begin
        for (int p = 0; p < 300; p++) begin
          ready_percent = (p / 40) % 2 == 0 ? 80 : 10;
          write_packet($urandom_range(0, 1), PACKET_BYTES);
          repeat ($urandom_range(0, 200)) @(posedge clk);
        end
        random_flush = 1'b0;
      end
      begin
        while (random_flush) begin
          @(posedge clk);
          if ($urandom_range(0, 999) == 0) begin
            flush <= 1'b1;
            repeat ($urandom_range(1, 4)) @(posedge clk);
            flush <= 1'b0;
          end
        end
      end
    join
    wait_drained();
    $display("METRIC flush_clocks %0d", flush_clocks);
    $display("METRIC flush_clocks_stored %0d", flush_clocks_stored);
    $display("METRIC flush_releases %0d", flush_releases);
    $display("METRIC flush_lost %0d", flush_lost);
    if (flush_clocks_stored == 0 || flush_releases == 0 || flush_lost == 0) begin
      $error("tb: flushes missed a case: %0d clocks with stored packets, %0d releases, %0d lost",
             flush_clocks_stored, flush_releases, flush_lost);
      errors++;
    end

    // Reset in mid-traffic, then a transfer right after it
    sink_hold = 1'b1;
    write_packet(0, PACKET_BYTES);
    write_packet(0, 90);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    sequence_number++;
    @(posedge clk);
    if (tvalid) begin
      $error("tb: tvalid high right after reset");
      errors++;
    end
    sink_hold = 1'b0;
    write_packet(0, PACKET_BYTES);
    write_packet(2, PACKET_BYTES);
    wait_drained();

    $display("METRIC delivered %0d", delivered);
    $display("METRIC drops %0d", drops_seen);
    $display("METRIC drops_model %0d", drops_model);
    if (drops_seen != drops_model) begin
      $error("tb: %0d drop pulses, model %0d", drops_seen, drops_model);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    longint cycles;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $fatal(1, "tb: watchdog");
      end
    end
  end

endmodule
