// =============================================================================
// tb.sv : packet FIFO proof properties as concurrent assertions
// =============================================================================

module tb;

  import cdm_pkg::*;
  import cdm_outer_pkg::*;

  localparam int unsigned CYCLES = 600000;
  localparam int unsigned WATCHDOG = 650000;
  localparam int unsigned STALL_MAX = 4;
  localparam logic [1:0] TAG_IDLE = 2'd0;
  localparam logic [1:0] TAG_WRITING = 2'd1;
  localparam logic [1:0] TAG_STORED = 2'd2;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Upstream packet framing
  // ---------------------------------------------------------------------------
  logic                  flush;
  logic                  valid;
  logic [           7:0] data;
  logic                  error;
  logic                  tready;
  logic                  restart;
  logic                  tag_packet;
  logic                  tag_byte;
  logic [BYTE_IDX_W-1:0] in_index_r;
  logic                  first;
  logic                  last;

  assign first = (in_index_r == '0);
  assign last  = (32'(in_index_r) == PACKET_BYTES - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || (flush && restart)) begin
      in_index_r <= '0;
    end else if (valid) begin
      in_index_r <= last ? '0 : in_index_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic       tvalid;
  logic [7:0] tdata;
  logic       tlast;
  logic [1:0] tuser;
  logic       drop_pulse;

  cdm_outer_pfifo dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_valid     (valid),
      .i_byte      (data),
      .i_first     (first),
      .i_last      (last),
      .i_error     (error),
      .o_ts_tvalid (tvalid),
      .i_ts_tready (tready),
      .o_ts_tdata  (tdata),
      .o_ts_tlast  (tlast),
      .o_ts_tuser  (tuser),
      .o_drop_pulse(drop_pulse)
  );

  // ---------------------------------------------------------------------------
  // Packet count model
  // ---------------------------------------------------------------------------
  logic                     run;
  logic                     offer;
  logic                     admit;
  logic                     commit;
  logic                     take;
  logic                     release_packet;
  logic                     writing_r;
  logic [PFIFO_COUNT_W-1:0] stored_r;
  logic [   BYTE_IDX_W-1:0] out_index_r;
  logic                     packet_error_r;

  assign run            = rst_n && !flush;
  assign offer          = run && valid && first;
  assign admit          = offer && (32'(stored_r) < PFIFO_PACKETS);
  assign commit         = run && valid && last && writing_r;
  assign take           = tvalid && tready;
  assign release_packet = take && tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing_r   <= 1'b0;
      stored_r    <= '0;
      out_index_r <= '0;
    end else begin
      if (flush || (valid && last)) begin
        writing_r <= 1'b0;
      end else if (valid && first) begin
        writing_r <= admit;
      end
      stored_r <= stored_r + PFIFO_COUNT_W'(commit) - PFIFO_COUNT_W'(release_packet);
      if (take) begin
        out_index_r <= tlast ? '0 : out_index_r + 1'b1;
      end
    end
    if (take && (out_index_r == '0)) begin
      packet_error_r <= tuser[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Tagged packet and byte
  // ---------------------------------------------------------------------------
  logic [              1:0] tag_state_r;
  logic [PFIFO_COUNT_W-1:0] tag_ahead_r;
  logic                     tag_byte_r;
  logic [   BYTE_IDX_W-1:0] tag_index_r;
  logic [              7:0] tag_data_r;
  logic                     tag_error_r;
  logic                     tag_here;
  logic                     take_tag_byte;
  logic                     tag_check;

  assign tag_here = (tag_state_r == TAG_STORED) && (tag_ahead_r == '0);
  assign take_tag_byte = run && valid && tag_byte && !tag_byte_r &&
      (((tag_state_r == TAG_IDLE) && admit && tag_packet) || (tag_state_r == TAG_WRITING));
  assign tag_check = tvalid && tag_here && tag_byte_r && (out_index_r == tag_index_r);

  always_ff @(posedge clk) begin
    if (!rst_n || (flush && (tag_state_r == TAG_WRITING))) begin
      tag_state_r <= TAG_IDLE;
      tag_byte_r  <= 1'b0;
    end else begin
      unique case (tag_state_r)
        TAG_IDLE: begin
          if (admit && tag_packet) begin
            tag_state_r <= TAG_WRITING;
          end
        end
        TAG_WRITING: begin
          if (valid && last) begin
            tag_state_r <= TAG_STORED;
            tag_ahead_r <= stored_r - PFIFO_COUNT_W'(release_packet);
          end
        end
        TAG_STORED: begin
          if (release_packet) begin
            if (tag_ahead_r == '0) begin
              tag_state_r <= TAG_IDLE;
              tag_byte_r  <= 1'b0;
            end else begin
              tag_ahead_r <= tag_ahead_r - 1'b1;
            end
          end
        end
        default: tag_state_r <= TAG_IDLE;
      endcase
      if (take_tag_byte) begin
        tag_byte_r  <= 1'b1;
        tag_index_r <= in_index_r;
        tag_data_r  <= data;
        tag_error_r <= error;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned failures = 0;
  int unsigned cycle = 0;
  int unsigned drops = 0;
  int unsigned checks = 0;
  int unsigned kept = 0;
  int unsigned flushes = 0;
  int unsigned packets = 0;
  int          flush_left = 0;
  logic        packet_error = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
    if (drop_pulse) drops <= drops + 1;
    if (tag_check) checks <= checks + 1;
    if (release_packet) packets <= packets + 1;
    if (flush && (stored_r > 1)) kept <= kept + 1;
  end

  initial begin
    rst_n      = 1'b0;
    flush      = 1'b0;
    valid      = 1'b0;
    data       = '0;
    error      = 1'b0;
    tready     = 1'b0;
    restart    = 1'b0;
    tag_packet = 1'b0;
    tag_byte   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned step = 0; step < CYCLES; step++) begin
      int unsigned phase;
      @(negedge clk);
      phase = (step / 6000) % 4;
      rst_n = !((step % 97000) == 96999);
      if (flush_left > 0) begin
        flush_left--;
      end else if ($urandom_range(0, 999) == 0) begin
        flush_left = $urandom_range(1, 4);
        flushes++;
      end
      flush   = (flush_left > 0);
      restart = $urandom_range(0, 1);
      valid   = ($urandom_range(0, 99) < 70);
      data    = 8'($urandom);
      if (valid && first) packet_error = ($urandom_range(0, 7) == 0);
      error = packet_error;
      tready = (phase == 1) ?
          ($urandom_range(0, 19) == 0) : ($urandom_range(0, 99) < 60 + 10 * phase);
      tag_packet = ($urandom_range(0, 1) == 0);
      tag_byte = ($urandom_range(0, 99) == 0) || (valid && first && $urandom_range(0, 3) == 0);
    end

    if (drops < 20 || checks < 200 || kept < 5 || packets < 500) begin
      $error(
          "stimulus too weak: %0d drops, %0d tag checks, %0d flushes with stored packets, %0d packets",
          drops, checks, kept, packets);
      failures++;
    end
    $display("%0d packets, %0d drops, %0d tag checks, %0d flushes, %0d with stored packets",
             packets, drops, checks, flushes, kept);
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !tvalid)
  else begin
    failures++;
    $error("tvalid after a reset");
  end

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else begin
    failures++;
    $error("tvalid fell before tready");
  end

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      {tdata, tlast, tuser}
  ))
  else begin
    failures++;
    $error("payload changed before tready");
  end

  a_tlast_188 :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tlast == (32'(out_index_r) == PACKET_BYTES - 1))
  else begin
    failures++;
    $error("tlast %0b on byte %0d", $sampled(tlast), $sampled(out_index_r));
  end

  a_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tuser[0] == (out_index_r == '0))
  else begin
    failures++;
    $error("tuser[0] %0b on byte %0d", $sampled(tuser[0]), $sampled(out_index_r));
  end

  a_error_constant :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && (out_index_r != '0) |-> tuser[1] == packet_error_r)
  else begin
    failures++;
    $error("tuser[1] changed inside a packet");
  end

  a_drop_rule :
  assert property (@(posedge clk) disable iff (!rst_n) (offer && !admit) |=> drop_pulse)
  else begin
    failures++;
    $error("packet at a full FIFO not counted as dropped");
  end

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop_pulse |-> $past(offer && !admit))
  else begin
    failures++;
    $error("drop pulse without a packet at a full FIFO");
  end

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored_r) <= PFIFO_PACKETS)
  else begin
    failures++;
    $error("more than %0d packets stored", PFIFO_PACKETS);
  end

  a_output_stored :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> stored_r != '0)
  else begin
    failures++;
    $error("output with no packet stored");
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tvalid && (stored_r != '0)) [* STALL_MAX - 1] |=> tvalid || (stored_r == '0))
  else begin
    failures++;
    $error("stored packet not offered within %0d clocks", STALL_MAX - 1);
  end

  a_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_check |-> (tdata == tag_data_r) && (tuser == {tag_error_r, tag_index_r == '0}))
  else begin
    failures++;
    $error("tagged byte %0d read %h/%b, written %h/%b", $sampled(tag_index_r), $sampled(tdata),
           $sampled(tuser), $sampled(tag_data_r), $sampled(tag_error_r));
  end

endmodule
