// =============================================================================
// cdm_sdm_demap.sv : serial soft-metric demapper and block writer
// =============================================================================

module cdm_sdm_demap
  import cdm_pkg::*;
  import cdm_sdm_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_cell_valid,
    input  sdm_cell_t                    i_cell,
    input  desc_t                        i_cell_desc,
    output logic                         o_perm_rd,
    output const_e                       o_perm_const,
    output logic       [PERM_ADDR_W-1:0] o_perm_index,
    input  logic       [PERM_DATA_W-1:0] i_perm_data,
    output logic                         o_block_we,
    output logic                         o_block_bank,
    output logic       [PERM_DATA_W-1:0] o_block_addr,
    output sdm_soft_t                    o_block_wdata,
    output logic                         o_block_done,
    output sdm_block_t                   o_block_info,
    input  logic       [            1:0] i_bank_full
);

  localparam int unsigned CELL_FIFO_DEPTH = 4;
  localparam int unsigned QUEUE_W = $bits(sdm_cell_t) + $bits(desc_t);

  // ---------------------------------------------------------------------------
  // Cell queue
  // ---------------------------------------------------------------------------
  // Clean and erased cells can arrive a few clocks apart at a readout change,
  // and the writer waits here while its next bank is still being read.
  logic                    queue_full;
  logic                    queue_empty;
  logic                    queue_pop;
  logic      [QUEUE_W-1:0] queue_head;
  sdm_cell_t               head_cell;
  desc_t                   head_desc;

  cdm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(CELL_FIFO_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_cell_valid),
      .i_wdata({i_cell, i_cell_desc}),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_rdata(queue_head),
      .o_empty(queue_empty),
      // The queue count is not needed, full and empty suffice
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign {head_cell, head_desc} = queue_head;

  // ---------------------------------------------------------------------------
  // Cell sequencer
  // ---------------------------------------------------------------------------
  demap_state_e                    state_r;
  logic                            cell_erase_r;
  logic                            cell_symbol_first_r;
  // Constellation, rate and break flag are the only descriptor fields used
  // verilator lint_off UNUSEDSIGNAL
  desc_t                           cell_desc_r;
  // verilator lint_on UNUSEDSIGNAL
  cplx_t                           cell_z_r;
  logic         [         CSI_W:0] cell_csi_r;
  logic         [BLOCK_CELL_W-1:0] block_cell_r;
  logic                            block_symbol_first_r;
  logic                            write_bank_r;
  logic         [             2:0] bit_r;
  logic         [             2:0] bit_count;
  logic                            bit_last;
  logic         [ PERM_ADDR_W-1:0] bit_index_r;
  logic signed  [     SCALE_W-1:0] scale;
  logic signed  [   PRODUCT_W-1:0] product_re_r;
  logic signed  [   PRODUCT_W-1:0] product_im_r;
  logic signed  [    METRIC_W-1:0] metric_re_r;
  logic signed  [    METRIC_W-1:0] metric_im_r;
  logic signed  [    METRIC_W-1:0] metric_sel;
  logic signed  [    METRIC_W-1:0] metric_next;
  logic signed  [    METRIC_W-1:0] level;

  assign bit_count = bits_per_cell(cell_desc_r.constellation);
  assign bit_last = (bit_r == bit_count - 1'b1);
  assign queue_pop = (state_r == DEMAP_IDLE) && !queue_empty
                  && !((block_cell_r == '0) && i_bank_full[write_bank_r]);

  always_comb begin
    unique case (cell_desc_r.constellation)
      CONST_16QAM: scale = SCALE_W'(SCALE_16QAM);
      CONST_64QAM: scale = SCALE_W'(SCALE_64QAM);
      default:     scale = SCALE_W'(SCALE_QPSK);
    endcase
  end

  // D(m) = 2^(m+1) - |D(m+1)|, one add with the sign picking the operation
  assign metric_sel = bit_r[0] ? metric_im_r : metric_re_r;
  always_comb begin
    level = METRIC_W'(1) <<< (METRIC_FRAC_W + 32'(bit_count >> 1) - 1 - 32'(bit_r >> 1));
    if (metric_sel[METRIC_W-1]) begin
      metric_next = level + metric_sel;
    end else begin
      metric_next = level - metric_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r              <= DEMAP_IDLE;
      block_cell_r         <= '0;
      block_symbol_first_r <= 1'b0;
      write_bank_r         <= 1'b0;
      bit_r                <= '0;
      bit_index_r          <= '0;
    end else begin
      unique case (state_r)
        DEMAP_IDLE: begin
          if (queue_pop) begin
            state_r <= DEMAP_SCALE;
            if (head_cell.first) begin
              block_cell_r <= '0;
              bit_index_r  <= '0;
            end
          end
        end
        DEMAP_SCALE: begin
          state_r <= DEMAP_ROUND;
        end
        DEMAP_ROUND: begin
          state_r <= DEMAP_BITS;
          bit_r   <= '0;
          if (block_cell_r == '0) begin
            block_symbol_first_r <= cell_symbol_first_r;
          end
        end
        DEMAP_BITS: begin
          bit_r       <= bit_r + 1'b1;
          bit_index_r <= bit_index_r + 1'b1;
          if (bit_last) begin
            state_r <= DEMAP_IDLE;
            if (32'(block_cell_r) == BLOCK_CELLS - 1) begin
              block_cell_r <= '0;
              bit_index_r  <= '0;
              write_bank_r <= !write_bank_r;
            end else begin
              block_cell_r <= block_cell_r + 1'b1;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      cell_erase_r        <= head_cell.erase;
      cell_symbol_first_r <= head_cell.first;
      cell_desc_r         <= head_desc;
      cell_z_r            <= head_cell.z;
      cell_csi_r          <= {1'b0, head_cell.csi};
    end
  end

  // Axis values in ASK units
  always_ff @(posedge i_clk) begin
    if (state_r == DEMAP_SCALE) begin
      product_re_r <= cell_z_r.re * scale;
      product_im_r <= cell_z_r.im * scale;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == DEMAP_ROUND) begin
      metric_re_r <= METRIC_W'((product_re_r + (PRODUCT_W'(1) <<< (R_SHIFT - 1))) >>> R_SHIFT);
      metric_im_r <= METRIC_W'((product_im_r + (PRODUCT_W'(1) <<< (R_SHIFT - 1))) >>> R_SHIFT);
    end else if (state_r == DEMAP_BITS) begin
      if (bit_r[0]) begin
        metric_im_r <= metric_next;
      end else begin
        metric_re_r <= metric_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Soft value and position
  // ---------------------------------------------------------------------------
  logic                          p1_valid_r;
  logic                          p1_erase_r;
  logic signed [SOFT_PROD_W-1:0] p1_product_r;
  logic                          p1_done_r;
  logic                          p1_bank_r;
  sdm_block_t                    p1_info_r;
  logic signed [SOFT_PROD_W-1:0] p1_rounded;
  soft_t                         p1_soft;

  assign o_perm_rd    = (state_r == DEMAP_BITS);
  assign o_perm_const = cell_desc_r.constellation;
  assign o_perm_index = bit_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p1_valid_r <= 1'b0;
      p1_done_r  <= 1'b0;
    end else begin
      p1_valid_r <= (state_r == DEMAP_BITS);
      p1_done_r  <= (state_r == DEMAP_BITS) && bit_last && (32'(block_cell_r) == BLOCK_CELLS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == DEMAP_BITS) begin
      p1_erase_r              <= cell_erase_r;
      p1_product_r            <= metric_sel * $signed(cell_csi_r);
      p1_bank_r               <= write_bank_r;
      p1_info_r.symbol_first  <= block_symbol_first_r;
      p1_info_r.seq_break     <= cell_desc_r.seq_break;
      p1_info_r.constellation <= cell_desc_r.constellation;
      p1_info_r.rate          <= cell_desc_r.rate;
    end
  end

  // round(4 D csi / 64), saturated
  assign p1_rounded = (p1_product_r + (SOFT_PROD_W'(1) <<< (SOFT_SHIFT - 1))) >>> SOFT_SHIFT;
  always_comb begin
    if (p1_erase_r) begin
      p1_soft = '0;
    end else if (p1_rounded > SOFT_PROD_W'(SOFT_MAX)) begin
      p1_soft = soft_t'(SOFT_MAX);
    end else if (p1_rounded < -SOFT_PROD_W'(SOFT_MAX)) begin
      p1_soft = soft_t'(-SOFT_MAX);
    end else begin
      p1_soft = soft_t'(p1_rounded);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_block_we   <= 1'b0;
      o_block_done <= 1'b0;
    end else begin
      o_block_we   <= p1_valid_r;
      o_block_done <= p1_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      o_block_bank        <= p1_bank_r;
      o_block_addr        <= i_perm_data;
      o_block_wdata.erase <= p1_erase_r;
      o_block_wdata.value <= p1_soft;
      o_block_info        <= p1_info_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_queue_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_cell_valid |-> !queue_full;
  endproperty
  a_queue_no_overflow :
  assert property (p_queue_no_overflow)
  else $error("cdm_sdm_demap: cell queue overflow");

  property p_block_write_free;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_block_we |-> !i_bank_full[o_block_bank];
  endproperty
  a_block_write_free :
  assert property (p_block_write_free)
  else $error("cdm_sdm_demap: write into a bank still being read");

  property p_block_in_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_block_we |-> (32'(o_block_addr) < BLOCK_CELLS * 32'(bits_per_cell(
        o_block_info.constellation
    )));
  endproperty
  a_block_in_range :
  assert property (p_block_in_range)
  else $error("cdm_sdm_demap: permutation entry outside the block");

  // A symbol always starts a block
  property p_symbol_on_block;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (queue_pop && head_cell.first) |-> (block_cell_r == '0);
  endproperty
  a_symbol_on_block :
  assert property (p_symbol_on_block)
  else $error("cdm_sdm_demap: symbol does not start on a block boundary");
`endif

endmodule
