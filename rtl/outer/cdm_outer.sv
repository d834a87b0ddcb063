// =============================================================================
// cdm_outer.sv : outer decoder, sync to transport stream packets
// =============================================================================

module cdm_outer
  import cdm_pkg::*;
  import cdm_outer_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_bit_valid,
    input  bit_beat_t                      i_bit,
    input  logic          [           3:0] i_sync_confirm,
    input  logic          [   OTHER_W-1:0] i_sync_other,
    input  logic          [HOLD_REG_W-1:0] i_sync_hold,
    input  logic          [ ED_SEED_W-1:0] i_ed_seed,
    output logic                           o_ts_tvalid,
    input  logic                           i_ts_tready,
    output logic          [           7:0] o_ts_tdata,
    output logic                           o_ts_tlast,
    output logic          [           1:0] o_ts_tuser,
    output outer_status_t                  o_status
);

  // ---------------------------------------------------------------------------
  // Sync search
  // ---------------------------------------------------------------------------
  logic               sync_valid;
  logic [        7:0] sync_byte;
  logic               sync_first;
  logic               sync_erase;
  logic               lock_start;
  logic               move_start;
  logic [GROUP_W-1:0] group;
  logic               group_valid;
  logic               doubt;
  logic               lock;

  cdm_outer_sync u_sync (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_bit_valid   (i_bit_valid),
      .i_bit         (i_bit),
      .i_sync_confirm(i_sync_confirm),
      .i_sync_other  (i_sync_other),
      .i_sync_hold   (i_sync_hold),
      .o_byte_valid  (sync_valid),
      .o_byte        (sync_byte),
      .o_byte_first  (sync_first),
      .o_byte_erase  (sync_erase),
      .o_lock_start  (lock_start),
      .o_move_start  (move_start),
      .o_group       (group),
      .o_group_valid (group_valid),
      .o_doubt       (doubt),
      .o_lock        (lock)
  );

  // ---------------------------------------------------------------------------
  // Deinterleaver
  // ---------------------------------------------------------------------------
  logic       forney_valid;
  logic [7:0] forney_byte;
  logic       forney_first;
  logic       forney_erase;
  logic       forney_group_start;
  logic       forney_abort;

  cdm_outer_forney u_forney (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_lock       (lock),
      .i_byte_valid (sync_valid),
      .i_byte       (sync_byte),
      .i_byte_first (sync_first),
      .i_byte_erase (sync_erase),
      .i_lock_start (lock_start),
      .i_move_start (move_start),
      .i_group      (group),
      .i_group_valid(group_valid),
      .o_valid      (forney_valid),
      .o_byte       (forney_byte),
      .o_byte_erase (forney_erase),
      .o_first      (forney_first),
      .o_group_start(forney_group_start),
      .o_abort      (forney_abort)
  );

  // ---------------------------------------------------------------------------
  // Reed-Solomon decoder
  // ---------------------------------------------------------------------------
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
  logic                           rs_valid;
  logic       [              7:0] rs_byte;
  logic                           rs_first;
  logic                           rs_last;
  logic                           rs_error;
  logic                           rs_group_start;
  logic                           result_valid;
  rs_result_t                     result;

  cdm_outer_rs_syn u_rs_syn (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_valid      (forney_valid),
      .i_byte       (forney_byte),
      .i_first      (forney_first),
      .i_byte_erase (forney_erase),
      .i_group_start(forney_group_start),
      .i_abort      (forney_abort),
      .o_ram_we     (ram_we),
      .o_ram_waddr  (ram_waddr),
      .o_ram_wdata  (ram_wdata),
      .o_valid      (syn_valid),
      .o_syn        (syn)
  );

  // enables held off in reset, whatever the start state
  cdm_ram_1r1w #(
      .DEPTH(RS_RAM_DEPTH),
      .WIDTH(8)
  ) u_codeword_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we && i_rst_n),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re && i_rst_n),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  cdm_outer_rs_kes u_rs_kes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(syn_valid),
      .i_syn  (syn),
      .o_valid(key_valid),
      .o_key  (key)
  );

  cdm_outer_rs_chien u_rs_chien (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_valid       (key_valid),
      .i_key         (key),
      .o_ram_re      (ram_re),
      .o_ram_raddr   (ram_raddr),
      .i_ram_rdata   (ram_rdata),
      .o_valid       (rs_valid),
      .o_byte        (rs_byte),
      .o_first       (rs_first),
      .o_last        (rs_last),
      .o_error       (rs_error),
      .o_group_start (rs_group_start),
      .o_result_valid(result_valid),
      .o_result      (result)
  );

  // ---------------------------------------------------------------------------
  // Doubt tags
  // ---------------------------------------------------------------------------
  // Each codeword is tagged with the doubt of the group phase as its first
  // byte leaves the deinterleaver. The tag joins a queue when the codeword is
  // complete, so a codeword cut short by a loss of sync or a move leaves no
  // tag, and codewords leave the decoder stages in order, at most three at a
  // time.
  localparam int unsigned TAGS = 4;

  logic                      tag_in_r;
  logic [          TAGS-1:0] tag_queue_r;
  logic [$clog2(TAGS+1)-1:0] tag_count_r;
  logic                      tag_pop;
  logic                      rs_doubt;

  assign tag_pop  = rs_valid && rs_first;
  assign rs_doubt = tag_queue_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tag_in_r    <= 1'b0;
      tag_queue_r <= '0;
      tag_count_r <= '0;
    end else begin
      if (forney_valid && forney_first) begin
        tag_in_r <= doubt;
      end
      unique case ({
        syn_valid, tag_pop
      })
        2'b10: begin
          tag_queue_r[tag_count_r[$clog2(TAGS)-1:0]] <= tag_in_r;
          tag_count_r                                <= tag_count_r + 1'b1;
        end
        2'b01: begin
          tag_queue_r <= tag_queue_r >> 1;
          tag_count_r <= tag_count_r - 1'b1;
        end
        2'b11: begin
          tag_queue_r                                     <= tag_queue_r >> 1;
          tag_queue_r[tag_count_r[$clog2(TAGS)-1:0]-1'b1] <= tag_in_r;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Descrambler
  // ---------------------------------------------------------------------------
  logic       ts_valid;
  logic [7:0] ts_byte;
  logic       ts_first;
  logic       ts_last;
  logic       ts_error;

  cdm_outer_descr u_descr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_ed_seed    (i_ed_seed),
      .i_valid      (rs_valid),
      .i_byte       (rs_byte),
      .i_first      (rs_first),
      .i_last       (rs_last),
      .i_error      (rs_error),
      .i_group_start(rs_group_start),
      .i_doubt      (rs_doubt),
      .i_lock_start (lock_start),
      .o_valid      (ts_valid),
      .o_byte       (ts_byte),
      .o_first      (ts_first),
      .o_last       (ts_last),
      .o_error      (ts_error)
  );

  // ---------------------------------------------------------------------------
  // Packet FIFO
  // ---------------------------------------------------------------------------
  logic drop_pulse;

  cdm_outer_pfifo u_pfifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (ts_valid),
      .i_byte      (ts_byte),
      .i_first     (ts_first),
      .i_last      (ts_last),
      .i_error     (ts_error),
      .o_ts_tvalid (o_ts_tvalid),
      .i_ts_tready (i_ts_tready),
      .o_ts_tdata  (o_ts_tdata),
      .o_ts_tlast  (o_ts_tlast),
      .o_ts_tuser  (o_ts_tuser),
      .o_drop_pulse(drop_pulse)
  );

  // ---------------------------------------------------------------------------
  // Status counters
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] packet_count_r;
  logic [COUNT_W-1:0] corrected_bytes_r;
  logic [COUNT_W-1:0] corrected_bits_r;
  logic [COUNT_W-1:0] uncorrectable_r;
  logic [COUNT_W-1:0] drop_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      packet_count_r    <= '0;
      corrected_bytes_r <= '0;
      corrected_bits_r  <= '0;
      uncorrectable_r   <= '0;
      drop_count_r      <= '0;
    end else begin
      if (result_valid) begin
        packet_count_r <= packet_count_r + 1'b1;
        if (result.fail) begin
          uncorrectable_r <= uncorrectable_r + 1'b1;
        end else begin
          corrected_bytes_r <= corrected_bytes_r + COUNT_W'(result.bytes);
          corrected_bits_r  <= corrected_bits_r + COUNT_W'(result.bits);
        end
      end
      if (drop_pulse) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delivery
  // ---------------------------------------------------------------------------
  // Only a codeword that the deinterleaver passed after the present lock may
  // set delivering, never one still draining from before a loss of sync.
  logic started_r;
  logic delivering_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || !lock) begin
      started_r    <= 1'b0;
      delivering_r <= 1'b0;
    end else begin
      if (forney_valid) begin
        started_r <= 1'b1;
      end
      if (started_r && ts_valid && ts_first) begin
        delivering_r <= 1'b1;
      end
    end
  end

  assign o_status.sync            = lock;
  assign o_status.delivering      = delivering_r && lock;
  assign o_status.packet_count    = packet_count_r;
  assign o_status.corrected_bytes = corrected_bytes_r;
  assign o_status.corrected_bits  = corrected_bits_r;
  assign o_status.uncorrectable   = uncorrectable_r;
  assign o_status.drop_count      = drop_count_r;
  assign o_status.drop_pulse      = drop_pulse;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_tlast_closes_packet;
    @(posedge i_clk) disable iff (!i_rst_n) o_ts_tvalid && o_ts_tlast |-> !o_ts_tuser[0];
  endproperty
  a_tlast_closes_packet :
  assert property (p_tlast_closes_packet)
  else $error("cdm_outer: tlast on a first byte");

  property p_tag_queue_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) (32'(tag_count_r) < TAGS || !syn_valid || tag_pop)
        && (tag_count_r != '0 || !tag_pop);
  endproperty
  a_tag_queue_bounded :
  assert property (p_tag_queue_bounded)
  else $error("cdm_outer: doubt tag queue overrun or underrun");

  property p_delivering_with_sync;
    @(posedge i_clk) disable iff (!i_rst_n) o_status.delivering |-> o_status.sync;
  endproperty
  a_delivering_with_sync :
  assert property (p_delivering_with_sync)
  else $error("cdm_outer: delivering without sync");
`endif

endmodule
