// =============================================================================
// cdm_outer_pfifo_prove.sv : proof harness for the packet FIFO
// =============================================================================

module cdm_outer_pfifo_prove
  import cdm_pkg::*;
  import cdm_outer_pkg::*;
#(
    parameter bit          CHECK_DATA = 1'b0,
    parameter int unsigned STALL_MAX  = 4
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input logic       i_valid,
    input logic [7:0] i_byte,
    input logic       i_error,
    input logic       i_ts_tready,
    input logic       i_restart,
    input logic       i_tag_packet,
    input logic       i_tag_byte
);

  localparam int unsigned WORD_W = $bits(pfifo_word_t);
  localparam logic [1:0] TAG_IDLE = 2'd0;
  localparam logic [1:0] TAG_WRITING = 2'd1;
  localparam logic [1:0] TAG_STORED = 2'd2;

  // ---------------------------------------------------------------------------
  // Upstream packet framing
  // ---------------------------------------------------------------------------
  // Bytes arrive in packets of 188 with a constant error flag. After a flush
  // the source may restart at a first byte or carry on with the old packet.
  logic                  init_r = 1'b1;
  logic [BYTE_IDX_W-1:0] in_index_r;
  logic                  in_error_r;
  logic                  first;
  logic                  last;

  assign first = (in_index_r == '0);
  assign last  = (32'(in_index_r) == PACKET_BYTES - 1);

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n || (i_flush && i_restart)) begin
      in_index_r <= '0;
    end else if (i_valid) begin
      in_index_r <= last ? '0 : in_index_r + 1'b1;
      if (first) begin
        in_error_r <= i_error;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic       tvalid;
  logic [7:0] tdata;
  logic       tlast;
  logic [1:0] tuser;
  logic       drop_pulse;

  cdm_outer_pfifo dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (i_valid),
      .i_byte      (i_byte),
      .i_first     (first),
      .i_last      (last),
      .i_error     (i_error),
      .o_ts_tvalid (tvalid),
      .i_ts_tready (i_ts_tready),
      .o_ts_tdata  (tdata),
      .o_ts_tlast  (tlast),
      .o_ts_tuser  (tuser),
      .o_drop_pulse(drop_pulse)
  );

  // ---------------------------------------------------------------------------
  // Packet count model
  // ---------------------------------------------------------------------------
  // A flush loses only a partly written packet. Reads go on during it.
  logic                     run;
  logic                     offer;
  logic                     admit;
  logic                     commit;
  logic                     take;
  logic                     release_packet;
  logic                     writing_r;
  logic [PFIFO_COUNT_W-1:0] stored_r;
  logic                     drop_expected_r;

  assign run            = i_rst_n && !i_flush;
  assign offer          = run && i_valid && first;
  assign admit          = offer && (32'(stored_r) < PFIFO_PACKETS);
  assign commit         = run && i_valid && last && (writing_r || admit);
  assign take           = tvalid && i_ts_tready;
  assign release_packet = take && tlast;

  always_ff @(posedge i_clk) begin
    drop_expected_r <= offer && !admit;
    if (!i_rst_n) begin
      writing_r <= 1'b0;
      stored_r  <= '0;
    end else begin
      if (i_flush || (i_valid && last)) begin
        writing_r <= 1'b0;
      end else if (i_valid && first) begin
        writing_r <= admit;
      end
      stored_r <= stored_r + PFIFO_COUNT_W'(commit) - PFIFO_COUNT_W'(release_packet);
    end
  end

  // ---------------------------------------------------------------------------
  // Output framing and handshake history
  // ---------------------------------------------------------------------------
  logic [BYTE_IDX_W-1:0] out_index_r;
  logic [BYTE_IDX_W-1:0] stall_r;
  logic                  waiting_r;
  logic [           7:0] tdata_r;
  logic                  tlast_r;
  logic [           1:0] tuser_r;
  logic                  reset_r;

  always_ff @(posedge i_clk) begin
    reset_r   <= !i_rst_n;
    waiting_r <= i_rst_n && tvalid && !i_ts_tready;
    tdata_r   <= tdata;
    tlast_r   <= tlast;
    tuser_r   <= tuser;
    if (!i_rst_n) begin
      out_index_r <= '0;
    end else if (take) begin
      out_index_r <= tlast ? '0 : out_index_r + 1'b1;
    end
    if (!i_rst_n || tvalid || (stored_r == '0)) begin
      stall_r <= '0;
    end else begin
      stall_r <= stall_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Tagged packet and byte
  // ---------------------------------------------------------------------------
  // One admitted packet is followed by the number of stored packets ahead of
  // it, and one of its bytes by its value and its place in the packet.
  logic [              1:0] tag_state_r;
  logic [PFIFO_COUNT_W-1:0] tag_ahead_r;
  logic                     tag_byte_r;
  logic [   BYTE_IDX_W-1:0] tag_index_r;
  logic [              7:0] tag_data_r;
  logic                     tag_error_r;
  logic                     tag_here;
  logic                     take_tag_byte;

  assign tag_here = (tag_state_r == TAG_STORED) && (tag_ahead_r == '0);
  assign take_tag_byte = run && i_valid && i_tag_byte && !tag_byte_r &&
      (((tag_state_r == TAG_IDLE) && admit && i_tag_packet) || (tag_state_r == TAG_WRITING));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_flush && (tag_state_r == TAG_WRITING))) begin
      tag_state_r <= TAG_IDLE;
      tag_byte_r  <= 1'b0;
    end else begin
      unique case (tag_state_r)
        TAG_IDLE: begin
          if (admit && i_tag_packet) begin
            tag_state_r <= TAG_WRITING;
          end
        end
        TAG_WRITING: begin
          if (i_valid && last) begin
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
        tag_data_r  <= i_byte;
        tag_error_r <= i_error;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One-word memory abstraction
  // ---------------------------------------------------------------------------
  // The packet memory is cut from the proof. Only the word of the tagged byte
  // is modelled, and a read of its address returns it, old word first.
  logic                    ram_we;
  logic [PFIFO_ADDR_W-1:0] ram_waddr;
  logic [      WORD_W-1:0] ram_wdata;
  logic                    ram_re;
  logic [PFIFO_ADDR_W-1:0] ram_raddr;
  logic [      WORD_W-1:0] ram_rdata;
  logic                    track_r;
  logic [PFIFO_ADDR_W-1:0] track_addr_r;
  logic [      WORD_W-1:0] track_word_r;
  logic                    read_hit_r;
  logic [      WORD_W-1:0] read_word_r;

  assign ram_we    = dut.u_packet_ram.i_we;
  assign ram_waddr = dut.u_packet_ram.i_waddr;
  assign ram_wdata = dut.u_packet_ram.i_wdata;
  assign ram_re    = dut.u_packet_ram.i_re;
  assign ram_raddr = dut.u_packet_ram.i_raddr;
  assign ram_rdata = dut.u_packet_ram.o_rdata;

  always_ff @(posedge i_clk) begin
    read_hit_r  <= track_r && ram_re && (ram_raddr == track_addr_r);
    read_word_r <= track_word_r;
    if (take_tag_byte) begin
      track_r      <= 1'b1;
      track_addr_r <= ram_waddr;
      track_word_r <= ram_wdata;
    end else if (ram_we && (ram_waddr == track_addr_r)) begin
      track_word_r <= ram_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (!track_r);
    end
    if (i_valid && !first) begin
      assume (i_error == in_error_r);
    end
    if (read_hit_r) begin
      assume (ram_rdata == read_word_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Design state seen by the invariants
  // ---------------------------------------------------------------------------
  // The proof runs by induction, so these tie the models to the design state.
  localparam int unsigned SUM_W = PFIFO_ADDR_W + 1;

  function automatic logic [PFIFO_ADDR_W-1:0] packet_address(
      input logic [PFIFO_ADDR_W-1:0] base, input logic [PFIFO_COUNT_W-1:0] packets,
      input logic [BYTE_IDX_W-1:0] index);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(base) + SUM_W'(packets) * SUM_W'(PACKET_BYTES);
    if (32'(sum) >= PFIFO_DEPTH) begin
      sum = sum - SUM_W'(PFIFO_DEPTH);
    end
    sum = sum + SUM_W'(index);
    if (32'(sum) >= PFIFO_DEPTH) begin
      sum = sum - SUM_W'(PFIFO_DEPTH);
    end
    return sum[PFIFO_ADDR_W-1:0];
  endfunction

  logic                    read_active;
  logic [PFIFO_ADDR_W-1:0] read_base;
  logic [  BYTE_IDX_W-1:0] read_index;
  logic                    fetch_r;
  logic                    fetch_last_r;
  logic [             2:0] queue_count;
  logic [             1:0] queue_rd_ptr;
  logic [             1:0] queue_wr_ptr;
  logic [        WORD_W:0] queue_word   [PFIFO_QUEUE];
  logic [      WORD_W-1:0] tag_word;
  logic [  BYTE_IDX_W-1:0] fetched;
  logic [  BYTE_IDX_W-1:0] tag_slot;

  assign read_active  = dut.read_active_r;
  assign read_base    = dut.read_base_r;
  assign read_index   = dut.read_index_r;
  assign fetch_r      = dut.fetch_r;
  assign fetch_last_r = dut.fetch_last_r;
  assign queue_count  = dut.u_queue.count_r;
  assign queue_rd_ptr = dut.u_queue.rd_ptr_r;
  assign queue_wr_ptr = dut.u_queue.wr_ptr_r;
  assign tag_word     = {tag_error_r, tag_index_r == '0, tag_data_r};
  assign fetched      = out_index_r + BYTE_IDX_W'(queue_count);
  assign tag_slot     = tag_index_r - out_index_r;

  for (genvar slot = 0; slot < PFIFO_QUEUE; slot++) begin : g_queue
    assign queue_word[slot] = dut.u_queue.mem_r[2'(queue_rd_ptr+2'(slot))];
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_r) begin
      inv_in_index : assert (32'(in_index_r) < PACKET_BYTES);
      inv_stored : assert (stored_r == dut.stored_r);
      a_stored_bound : assert (32'(stored_r) <= PFIFO_PACKETS);
      inv_writing : assert (writing_r == dut.write_active_r);
      inv_write_index : assert (!writing_r || (dut.write_index_r == in_index_r));
      inv_writing_room : assert (!writing_r || (32'(stored_r) < PFIFO_PACKETS));
      inv_write_base : assert (dut.write_base_r == packet_address(read_base, stored_r, '0));
      inv_read_base :
      assert ((32'(read_base) % PACKET_BYTES == 0) && (32'(read_base) < PFIFO_DEPTH));
      inv_read_idle :
      assert (read_active || ((out_index_r == '0) && (queue_count == '0) && !fetch_r));
      inv_read_busy : assert (!read_active || (stored_r != '0));
      inv_read_index :
      assert (!read_active ||
          (32'(read_index) == 32'(out_index_r) + 32'(queue_count) + 32'(fetch_r)));
      inv_read_bound : assert (32'(read_index) <= PACKET_BYTES);
      inv_queue_room : assert (32'(queue_count) + 32'(fetch_r) <= PFIFO_QUEUE);
      inv_queue_ptr : assert (queue_wr_ptr == 2'(queue_rd_ptr + queue_count[1:0]));
      inv_fetch_last : assert (fetch_last_r == (fetch_r && (32'(fetched) == PACKET_BYTES - 1)));
    end
  end

  for (genvar slot = 0; slot < PFIFO_QUEUE; slot++) begin : g_queue_last
    always_comb begin
      if (!init_r && (slot < 32'(queue_count))) begin
        inv_queue_last :
        assert (queue_word[slot][WORD_W] == (32'(out_index_r) + slot == PACKET_BYTES - 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The tag invariants sit with the data properties that need them.
  if (!CHECK_DATA) begin : g_stream
    always_comb begin
      if (!init_r) begin
        // a reset cycle ends a stalled transfer, as AXI4-Stream allows
        a_reset_quiet : assert ((!reset_r && i_rst_n) || !tvalid);
        a_tvalid_held : assert (!waiting_r || !i_rst_n || tvalid);
        a_payload_held :
        assert (!waiting_r || !i_rst_n || ({tdata, tlast, tuser} == {tdata_r, tlast_r, tuser_r}));
        a_tlast_188 : assert (!tvalid || (tlast == (32'(out_index_r) == PACKET_BYTES - 1)));
        a_drop_rule : assert (drop_pulse == drop_expected_r);
        a_output_stored : assert (!tvalid || (stored_r != '0));
        a_progress : assert (32'(stall_r) < STALL_MAX);
      end
    end
  end else begin : g_data
    always_comb begin
      if (!init_r && (tag_state_r == TAG_STORED)) begin
        inv_tag_ahead : assert (32'(tag_ahead_r) < 32'(stored_r));
        inv_tag_address :
        assert (!tag_byte_r || (track_r && (track_addr_r == packet_address(
            read_base, tag_ahead_r, tag_index_r
        ))));
      end
      if (!init_r && (tag_state_r == TAG_WRITING)) begin
        inv_tag_writing : assert (writing_r);
        inv_tag_written : assert (!tag_byte_r || (tag_index_r < in_index_r));
        inv_tag_write_address :
        assert (!tag_byte_r || (track_r && (track_addr_r == packet_address(
            dut.write_base_r, '0, tag_index_r
        ))));
      end
      if (!init_r && tag_byte_r) begin
        inv_tag_active : assert (tag_state_r != TAG_IDLE);
        inv_tag_index : assert (32'(tag_index_r) < PACKET_BYTES);
        inv_tag_word : assert (track_word_r == tag_word);
      end
      if (!init_r && tag_here && tag_byte_r && fetch_r && (fetched == tag_index_r)) begin
        inv_tag_in_flight : assert (read_hit_r && (read_word_r == tag_word));
      end
      if (!init_r && tag_here && tag_byte_r && read_active && (tag_index_r >= out_index_r) &&
          (32'(tag_slot) < 32'(queue_count))) begin
        inv_tag_queued : assert (queue_word[2'(tag_slot)][WORD_W-1:0] == tag_word);
      end
    end

    always_comb begin
      if (!init_r) begin
        a_tag_written : assert (!take_tag_byte || ram_we);
        a_tag_order :
        assert (!(tvalid && tag_here && tag_byte_r && (out_index_r == tag_index_r)) ||
            (tdata == tag_data_r && tuser == {tag_error_r, tag_index_r == '0}));
      end
    end
  end

endmodule
