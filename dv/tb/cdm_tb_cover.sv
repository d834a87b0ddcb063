// =============================================================================
// cdm_tb_cover.sv : port and boundary-net cover points
// =============================================================================

module cdm_tb_cover
  import cdm_pkg::*;
  import cdm_cover_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_lock,
    input logic  i_psel,
    input logic  i_penable,
    input logic  i_pwrite,
    input logic  [17:0] i_paddr,
    input logic  i_pready,
    input logic  i_pslverr,
    input logic  i_ts_tvalid,
    input logic  i_ts_tready,
    input logic  i_ts_tlast,
    input logic  [1:0] i_ts_tuser,
    input logic  i_cell_valid,
    input cell_beat_t i_cell,
    input desc_t i_cell_desc,
    input logic  i_datapath_flush
);

  localparam int unsigned EMPTY_CYCLES = 64;

  // ---------------------------------------------------------------------------
  // APB accesses
  // ---------------------------------------------------------------------------
  int unsigned waits = 0;

  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1 || i_psel !== 1'b1 || i_penable !== 1'b1) begin
      waits <= 0;
    end else if (i_pready === 1'b1) begin
      coverage().apb_access(int'(i_paddr), i_pwrite, waits, i_pslverr === 1'b1);
      waits <= 0;
    end else begin
      waits <= waits + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Packet FIFO empty
  // ---------------------------------------------------------------------------
  // Once a packet has ended, a stream idle for EMPTY_CYCLES while locked
  // means the FIFO held no whole packet
  int unsigned idle_cycles = 0;
  bit          after_packet = 1'b0;

  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      after_packet <= 1'b0;
      idle_cycles  <= 0;
    end else if (i_ts_tvalid === 1'b1) begin
      idle_cycles  <= 0;
      after_packet <= !(i_ts_tready === 1'b1 && i_ts_tlast === 1'b1) ? after_packet : 1'b1;
    end else if (after_packet && i_lock === 1'b1) begin
      idle_cycles <= idle_cycles + 1;
      if (idle_cycles + 1 == EMPTY_CYCLES) begin
        coverage().fifo(FIFO_EVENT_EMPTY);
        after_packet <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover properties
  // ---------------------------------------------------------------------------
  // tready low under the first, a middle and the last byte of a packet
  c_tready_low_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_ts_tvalid && !i_ts_tready && i_ts_tuser[0]);

  c_tready_low_middle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_ts_tvalid && !i_ts_tready && !i_ts_tuser[0] && !i_ts_tlast);

  c_tready_low_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_ts_tvalid && !i_ts_tready && i_ts_tlast);

  // A rotated-carrier symbol marked seq_break, other than the first symbol
  // after a flush
  logic after_flush = 1'b1;

  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1 || i_datapath_flush === 1'b1) after_flush <= 1'b1;
    else if (i_cell_valid === 1'b1 && i_cell.first) after_flush <= 1'b0;
  end

  c_fft_seq_break :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_cell_valid && i_cell.first && i_cell_desc.seq_break && !after_flush);

endmodule
