// =============================================================================
// cdm_outer_pfifo.sv : whole-packet FIFO with AXI4-Stream output
// =============================================================================

module cdm_outer_pfifo
  import cdm_pkg::*;
  import cdm_outer_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush,
    input  logic       i_valid,
    input  logic [7:0] i_byte,
    input  logic       i_first,
    input  logic       i_last,
    input  logic       i_error,
    output logic       o_ts_tvalid,
    input  logic       i_ts_tready,
    output logic [7:0] o_ts_tdata,
    output logic       o_ts_tlast,
    output logic [1:0] o_ts_tuser,
    output logic       o_drop_pulse
);

  localparam int unsigned WORD_W = $bits(pfifo_word_t);
  localparam int unsigned QUEUE_W = WORD_W + 1;

  function automatic logic [PFIFO_ADDR_W-1:0] next_base(input logic [PFIFO_ADDR_W-1:0] base);
    if (32'(base) == PFIFO_DEPTH - PACKET_BYTES) begin
      return '0;
    end
    return base + PFIFO_ADDR_W'(PACKET_BYTES);
  endfunction

  // ---------------------------------------------------------------------------
  // Packet count
  // ---------------------------------------------------------------------------
  // Stored packets include the one being read until its last byte leaves.
  logic [PFIFO_COUNT_W-1:0] stored_r;
  logic [PFIFO_COUNT_W-1:0] stored_nxt;
  logic                     commit;
  logic                     release_packet;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  logic                     write_active_r;
  logic [ PFIFO_ADDR_W-1:0] write_base_r;
  logic [ PFIFO_ADDR_W-1:0] write_base_nxt;
  logic [   BYTE_IDX_W-1:0] write_index_r;
  logic [   BYTE_IDX_W-1:0] write_index;
  logic                     admit;
  logic                     write_enable;
  logic                     drop;

  assign admit        = i_valid && i_first && (32'(stored_r) < PFIFO_PACKETS) && !i_flush;
  assign drop         = i_valid && i_first && !admit && !i_flush;
  assign write_index  = i_first ? '0 : write_index_r;
  assign write_enable = i_valid && !i_flush && (admit || (!i_first && write_active_r));
  assign commit       = write_enable && i_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_active_r <= 1'b0;
      write_index_r  <= '0;
      o_drop_pulse   <= 1'b0;
    end else begin
      o_drop_pulse <= drop;
      if (i_flush) begin
        write_active_r <= 1'b0;
        write_index_r  <= '0;
      end else if (i_valid) begin
        write_active_r <= write_enable && !i_last;
        write_index_r  <= write_index + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  // Fetches stay inside one packet, so at most one packet is past the memory.
  logic                           read_active_r;
  logic        [PFIFO_ADDR_W-1:0] read_base_r;
  logic        [  BYTE_IDX_W-1:0] read_index_r;
  logic                           fetch_r;
  logic                           fetch;
  logic                           fetch_last_r;
  logic                           start;
  logic                           queue_full;
  logic                           queue_empty;
  logic        [             2:0] queue_count;
  logic                           pop;
  logic        [     QUEUE_W-1:0] queue_in;
  logic        [     QUEUE_W-1:0] queue_out;
  logic        [      WORD_W-1:0] memory_word;
  pfifo_word_t                    head;
  logic                           head_last;

  assign start = !read_active_r && (stored_r != '0);
  assign fetch = read_active_r && (32'(read_index_r) < PACKET_BYTES) &&
      (32'(queue_count) + 32'(fetch_r) < PFIFO_QUEUE);
  assign pop = o_ts_tvalid && i_ts_tready;
  assign release_packet = pop && head_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r <= 1'b0;
      read_base_r   <= '0;
      read_index_r  <= '0;
      fetch_r       <= 1'b0;
      fetch_last_r  <= 1'b0;
    end else begin
      fetch_r      <= fetch;
      fetch_last_r <= fetch && (32'(read_index_r) == PACKET_BYTES - 1);
      if (start) begin
        read_active_r <= 1'b1;
        read_index_r  <= '0;
      end else if (release_packet) begin
        read_active_r <= 1'b0;
        read_base_r   <= next_base(read_base_r);
      end
      if (fetch) begin
        read_index_r <= read_index_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count and write base
  // ---------------------------------------------------------------------------
  // A flush changes neither the count nor the write base, so the bytes of a
  // partly written packet are overwritten by the next packet.
  always_comb begin
    stored_nxt     = stored_r;
    write_base_nxt = write_base_r;
    if (commit) begin
      write_base_nxt = next_base(write_base_r);
    end
    unique case ({
      commit, release_packet
    })
      2'b10:   stored_nxt = stored_r + 1'b1;
      2'b01:   stored_nxt = stored_r - 1'b1;
      default: stored_nxt = stored_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r     <= '0;
      write_base_r <= '0;
    end else begin
      stored_r     <= stored_nxt;
      write_base_r <= write_base_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Packet memory
  // ---------------------------------------------------------------------------
  pfifo_word_t write_word;

  assign write_word.error = i_error;
  assign write_word.first = i_first;
  assign write_word.data  = i_byte;

  // enables held off in reset, whatever the start state
  cdm_ram_1r1w #(
      .DEPTH(PFIFO_DEPTH),
      .WIDTH(WORD_W)
  ) u_packet_ram (
      .i_clk  (i_clk),
      .i_we   (write_enable && i_rst_n),
      .i_waddr(write_base_r + PFIFO_ADDR_W'(write_index)),
      .i_wdata(write_word),
      .i_re   (fetch && i_rst_n),
      .i_raddr(read_base_r + PFIFO_ADDR_W'(read_index_r)),
      .o_rdata(memory_word)
  );

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // The queue is never flushed, because the packet on the bus must complete.
  assign queue_in = {fetch_last_r, memory_word};

  cdm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(PFIFO_QUEUE)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (fetch_r),
      .i_wdata(queue_in),
      .o_full (queue_full),
      .i_pop  (pop),
      .o_rdata(queue_out),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign head        = pfifo_word_t'(queue_out[WORD_W-1:0]);
  assign head_last   = queue_out[WORD_W];
  assign o_ts_tvalid = !queue_empty && i_rst_n;

  // Stream sideband held at zero while empty, because the queue storage is not reset
  assign o_ts_tdata  = o_ts_tvalid ? head.data : '0;
  assign o_ts_tlast  = o_ts_tvalid && head_last;
  assign o_ts_tuser  = o_ts_tvalid ? {head.error, head.first} : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [PFIFO_COUNT_W-1:0] stored_kept;

  assign stored_kept = stored_r - PFIFO_COUNT_W'(release_packet);

  property p_tvalid_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_ts_tvalid && !i_ts_tready |=> o_ts_tvalid;
  endproperty
  a_tvalid_held :
  assert property (p_tvalid_held)
  else $error("cdm_outer_pfifo: tvalid fell before tready");

  property p_payload_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_ts_tvalid && !i_ts_tready |=> $stable(
        {o_ts_tdata, o_ts_tlast, o_ts_tuser}
    );
  endproperty
  a_payload_held :
  assert property (p_payload_held)
  else $error("cdm_outer_pfifo: payload changed before tready");

  property p_no_push_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) fetch_r |-> !queue_full || pop;
  endproperty
  a_no_push_when_full :
  assert property (p_no_push_when_full)
  else $error("cdm_outer_pfifo: output queue overrun");

  property p_stored_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(stored_r) <= PFIFO_PACKETS;
  endproperty
  a_stored_bounded :
  assert property (p_stored_bounded)
  else $error("cdm_outer_pfifo: more packets than slots");

  property p_whole_packets;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first && !i_flush |-> !write_active_r;
  endproperty
  a_whole_packets :
  assert property (p_whole_packets)
  else $error("cdm_outer_pfifo: packet started before the previous one ended");

  // A flush drops only the packet being written
  property p_flush_keeps_count;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush |=> stored_r == $past(
        stored_kept
    );
  endproperty
  a_flush_keeps_count :
  assert property (p_flush_keeps_count)
  else $error("cdm_outer_pfifo: flush changed the stored packet count");

  property p_flush_rewinds_write;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !write_active_r && $stable(
        write_base_r
    );
  endproperty
  a_flush_rewinds_write :
  assert property (p_flush_rewinds_write)
  else $error("cdm_outer_pfifo: flush moved the write base");
`endif

endmodule
