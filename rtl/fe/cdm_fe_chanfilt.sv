// =============================================================================
// cdm_fe_chanfilt.sv : channel filter and decimation to fs_bb
// =============================================================================

module cdm_fe_chanfilt
  import cdm_pkg::*;
  import cdm_fe_coef_pkg::*;
  import cdm_fe_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_flush,
    input  logic  i_valid,
    input  cplx_t i_data,
    output logic  o_valid,
    output cplx_t o_data
);

  localparam int unsigned TAPS = 2 * CHAN_HALF - 1;
  localparam int unsigned DEPTH = 128;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PAIR_W = $clog2(CHAN_HALF);
  localparam int unsigned COEF_FRAC_W = 15;
  localparam int unsigned OUT_SHIFT = COEF_FRAC_W - 1;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned HALF_W = SAMPLE_W / 2;
  localparam int unsigned PART_W = SAMPLE_W + HALF_W + 1;
  localparam int unsigned FILL_W = 6;
  localparam int unsigned ROUND_W = ACC_W - OUT_SHIFT;
  localparam int signed OUT_MAX = 2 ** (SAMPLE_W - 1) - 1;

  logic        [  ADDR_W-1:0] write_addr_r;
  logic                       phase_r;
  logic        [         1:0] pending_r;
  logic                       job_start;
  logic                       busy_r;
  logic        [  PAIR_W-1:0] pair_r;
  logic        [  ADDR_W-1:0] base_r;
  logic        [  FILL_W-1:0] filled_r;
  logic        [  ADDR_W-1:0] read_a_addr;
  logic        [  ADDR_W-1:0] read_b_addr;
  cplx_t                      read_a_data;
  cplx_t                      read_b_data;
  logic                       read_valid_r;
  logic                       read_first_r;
  logic                       read_last_r;
  logic                       read_mask_a_r;
  logic                       read_mask_b_r;
  logic        [  PAIR_W-1:0] read_pair_r;
  cplx_t                      pre_r;
  logic signed [SAMPLE_W-1:0] coef_r;
  logic                       pre_valid_r;
  logic                       pre_first_r;
  logic                       pre_last_r;
  logic signed [  PART_W-1:0] part_high_re_r;
  logic signed [  PART_W-1:0] part_high_im_r;
  logic signed [  PART_W-1:0] part_low_re_r;
  logic signed [  PART_W-1:0] part_low_im_r;
  logic                       part_valid_r;
  logic                       part_first_r;
  logic                       part_last_r;
  logic signed [   ACC_W-1:0] product_re_r;
  logic signed [   ACC_W-1:0] product_im_r;
  logic                       product_valid_r;
  logic                       product_first_r;
  logic                       product_last_r;
  logic signed [   ACC_W-1:0] acc_re_r;
  logic signed [   ACC_W-1:0] acc_im_r;
  logic                       acc_done_r;
  logic signed [ ROUND_W-1:0] rounded_re_r;
  logic signed [ ROUND_W-1:0] rounded_im_r;
  logic                       rounded_valid_r;
  sample_t                    operand_a_re;
  sample_t                    operand_a_im;
  sample_t                    operand_b_re;
  sample_t                    operand_b_im;

  function automatic logic signed [ROUND_W-1:0] round_off(input logic signed [ACC_W-1:0] value);
    return ROUND_W'((value + ACC_W'(2 ** (OUT_SHIFT - 1))) >>> OUT_SHIFT);
  endfunction

  // ---------------------------------------------------------------------------
  // Sample store
  // ---------------------------------------------------------------------------
  // Two copies give both taps of a symmetric pair in one clock.
  assign read_a_addr = base_r - ADDR_W'(pair_r);
  assign read_b_addr = base_r - ADDR_W'(TAPS - 1) + ADDR_W'(pair_r);

  cdm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(cplx_t))
  ) u_store_a (
      .i_clk  (i_clk),
      .i_we   (i_valid),
      .i_waddr(write_addr_r),
      .i_wdata(i_data),
      .i_re   (busy_r),
      .i_raddr(read_a_addr),
      .o_rdata(read_a_data)
  );

  cdm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(cplx_t))
  ) u_store_b (
      .i_clk  (i_clk),
      .i_we   (i_valid),
      .i_waddr(write_addr_r),
      .i_wdata(i_data),
      .i_re   (busy_r),
      .i_raddr(read_b_addr),
      .o_rdata(read_b_data)
  );

  // ---------------------------------------------------------------------------
  // Output scheduling
  // ---------------------------------------------------------------------------
  // Every second input asks for one output. Requests wait while the previous
  // output is still reading, because the Farrow can deliver two inputs close
  // together.
  assign job_start = (pending_r != '0) && (!busy_r || (pair_r == PAIR_W'(CHAN_HALF - 1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_addr_r <= '0;
      phase_r      <= 1'b0;
      pending_r    <= '0;
      busy_r       <= 1'b0;
      pair_r       <= '0;
      base_r       <= ADDR_W'(DEPTH - 1);
      filled_r     <= '0;
    end else begin
      if (i_valid) begin
        write_addr_r <= write_addr_r + ADDR_W'(1);
        phase_r      <= !phase_r;
      end
      pending_r <= pending_r + 2'(i_valid && phase_r) - 2'(job_start);

      if (job_start) begin
        busy_r <= 1'b1;
        pair_r <= '0;
        base_r <= base_r + ADDR_W'(2);
        if (busy_r && filled_r != FILL_W'(CHAN_HALF)) begin
          filled_r <= filled_r + FILL_W'(1);
        end
      end else if (busy_r) begin
        if (pair_r == PAIR_W'(CHAN_HALF - 1)) begin
          busy_r <= 1'b0;
          if (filled_r != FILL_W'(CHAN_HALF)) begin
            filled_r <= filled_r + FILL_W'(1);
          end
        end else begin
          pair_r <= pair_r + PAIR_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pre-add
  // ---------------------------------------------------------------------------
  // Taps older than the first sample after a flush read as zero, so stale
  // words in the store never reach the output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_valid_r  <= 1'b0;
      read_first_r  <= 1'b0;
      read_last_r   <= 1'b0;
      read_mask_a_r <= 1'b0;
      read_mask_b_r <= 1'b0;
      read_pair_r   <= '0;
    end else begin
      read_valid_r <= busy_r;
      read_first_r <= busy_r && (pair_r == '0);
      read_last_r <= busy_r && (pair_r == PAIR_W'(CHAN_HALF - 1));
      read_pair_r <= pair_r;
      read_mask_a_r <= (ADDR_W'(pair_r) > {filled_r, 1'b1});
      read_mask_b_r <= (pair_r == PAIR_W'(CHAN_HALF - 1))
                     || (ADDR_W'(TAPS - 1) - ADDR_W'(pair_r) > {filled_r, 1'b1});
    end
  end

  assign operand_a_re = read_mask_a_r ? '0 : read_a_data.re;
  assign operand_a_im = read_mask_a_r ? '0 : read_a_data.im;
  assign operand_b_re = read_mask_b_r ? '0 : read_b_data.re;
  assign operand_b_im = read_mask_b_r ? '0 : read_b_data.im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pre_r       <= '0;
      coef_r      <= '0;
      pre_valid_r <= 1'b0;
      pre_first_r <= 1'b0;
      pre_last_r  <= 1'b0;
    end else begin
      pre_valid_r <= read_valid_r;
      pre_first_r <= read_first_r;
      pre_last_r  <= read_last_r;
      if (read_valid_r) begin
        pre_r.re <= operand_a_re + operand_b_re;
        pre_r.im <= operand_a_im + operand_b_im;
        coef_r   <= CHAN_COEF[read_pair_r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply and accumulate
  // ---------------------------------------------------------------------------
  // The multiply takes two clocks, partial products on the high and low
  // bytes of the coefficient and then their sum.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      part_high_re_r  <= '0;
      part_high_im_r  <= '0;
      part_low_re_r   <= '0;
      part_low_im_r   <= '0;
      part_valid_r    <= 1'b0;
      part_first_r    <= 1'b0;
      part_last_r     <= 1'b0;
      product_re_r    <= '0;
      product_im_r    <= '0;
      product_valid_r <= 1'b0;
      product_first_r <= 1'b0;
      product_last_r  <= 1'b0;
      acc_re_r        <= '0;
      acc_im_r        <= '0;
      acc_done_r      <= 1'b0;
    end else begin
      part_valid_r <= pre_valid_r;
      part_first_r <= pre_first_r;
      part_last_r  <= pre_last_r;
      if (pre_valid_r) begin
        part_high_re_r <= pre_r.re * $signed(coef_r[SAMPLE_W-1:HALF_W]);
        part_high_im_r <= pre_r.im * $signed(coef_r[SAMPLE_W-1:HALF_W]);
        part_low_re_r  <= pre_r.re * $signed({1'b0, coef_r[HALF_W-1:0]});
        part_low_im_r  <= pre_r.im * $signed({1'b0, coef_r[HALF_W-1:0]});
      end
      product_valid_r <= part_valid_r;
      product_first_r <= part_first_r;
      product_last_r  <= part_last_r;
      if (part_valid_r) begin
        product_re_r <= (ACC_W'(part_high_re_r) <<< HALF_W) + ACC_W'(part_low_re_r);
        product_im_r <= (ACC_W'(part_high_im_r) <<< HALF_W) + ACC_W'(part_low_im_r);
      end
      acc_done_r <= product_valid_r && product_last_r;
      if (product_valid_r) begin
        acc_re_r <= (product_first_r ? '0 : acc_re_r) + product_re_r;
        acc_im_r <= (product_first_r ? '0 : acc_im_r) + product_im_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and output limit
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rounded_re_r    <= '0;
      rounded_im_r    <= '0;
      rounded_valid_r <= 1'b0;
      o_valid         <= 1'b0;
      o_data          <= '0;
    end else begin
      rounded_valid_r <= acc_done_r;
      if (acc_done_r) begin
        rounded_re_r <= round_off(acc_re_r);
        rounded_im_r <= round_off(acc_im_r);
      end
      o_valid <= rounded_valid_r;
      if (rounded_valid_r) begin
        o_data.re <= saturate(LIMIT_W'(rounded_re_r), OUT_MAX);
        o_data.im <= saturate(LIMIT_W'(rounded_im_r), OUT_MAX);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pending_r < 2'd3)
  else $error("cdm_fe_chanfilt: output requests overflow");

  a_output_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_valid |=> !o_valid [* (BB_SLOT - 1)])
  else $error("cdm_fe_chanfilt: outputs closer than BB_SLOT");
`endif

endmodule
