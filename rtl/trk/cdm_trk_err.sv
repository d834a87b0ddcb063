// =============================================================================
// cdm_trk_err.sv : sampling error from the half-band pilot sums
// =============================================================================

module cdm_trk_err
  import cdm_pkg::*;
#(
    parameter int unsigned SUM_W   = 32,
    parameter int unsigned ERROR_W = 20
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_pass_start,
    input  logic                      i_product_valid,
    input  logic signed [  SUM_W-1:0] i_product_re,
    input  logic signed [  SUM_W-1:0] i_product_im,
    input  logic signed [  BIN_W-1:0] i_product_centred,
    input  logic                      i_pass_done,
    output logic                      o_valid,
    output logic                      o_ok,
    output logic signed [ERROR_W-1:0] o_error
);

  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned INDEX_W = 20;
  localparam int unsigned COUNT_W8 = 8;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned RECIP_W = 16;
  // 2^24/D from the reciprocal m*2^-e of D*n_upper*n_lower
  localparam int unsigned SCALE_LOG2 = 24;

  // ---------------------------------------------------------------------------
  // Half-band sums
  // ---------------------------------------------------------------------------
  logic signed [   SUM_W-1:0] upper_re_r;
  logic signed [   SUM_W-1:0] upper_im_r;
  logic signed [   SUM_W-1:0] lower_re_r;
  logic signed [   SUM_W-1:0] lower_im_r;
  logic        [ INDEX_W-1:0] upper_index_r;
  logic        [ INDEX_W-1:0] lower_index_r;
  logic        [COUNT_W8-1:0] upper_count_r;
  logic        [COUNT_W8-1:0] lower_count_r;
  logic        [   BIN_W-1:0] centred_abs;

  assign centred_abs = i_product_centred[BIN_W-1] ? BIN_W'(-i_product_centred) :
                                                    BIN_W'(i_product_centred);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_pass_start) begin
      upper_re_r    <= '0;
      upper_im_r    <= '0;
      lower_re_r    <= '0;
      lower_im_r    <= '0;
      upper_index_r <= '0;
      lower_index_r <= '0;
      upper_count_r <= '0;
      lower_count_r <= '0;
    end else if (i_product_valid) begin
      if (i_product_centred > 0) begin
        upper_re_r    <= upper_re_r + i_product_re;
        upper_im_r    <= upper_im_r + i_product_im;
        upper_index_r <= upper_index_r + INDEX_W'(centred_abs);
        upper_count_r <= upper_count_r + 1'b1;
      end else if (i_product_centred < 0) begin
        lower_re_r    <= lower_re_r + i_product_re;
        lower_im_r    <= lower_im_r + i_product_im;
        lower_index_r <= lower_index_r + INDEX_W'(centred_abs);
        lower_count_r <= lower_count_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Normalized vectors and their angles
  // ---------------------------------------------------------------------------
  function automatic logic [4:0] norm_shift(input logic signed [SUM_W-1:0] re,
                                            input logic signed [SUM_W-1:0] im);
    logic [SUM_W-1:0] bits;
    bits = (re[SUM_W-1] ? ~re : re) | (im[SUM_W-1] ? ~im : im);
    norm_shift = '0;
    for (int bit_index = SAMPLE_W - 1; bit_index < SUM_W; bit_index++) begin
      if (bits[bit_index]) norm_shift = 5'(bit_index - SAMPLE_W + 2);
    end
  endfunction

  logic                      vector_go_r;
  logic                      vector_second_r;
  cplx_t                     upper_vector_r;
  cplx_t                     lower_vector_r;
  logic                      cordic_valid;
  logic                      cordic_tag;
  cplx_t                     cordic_in;
  logic                      angle_valid;
  logic        [        0:0] angle_tag;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [ANGLE_W-1:0] upper_angle_r;
  logic signed [ANGLE_W-1:0] delta_r;
  logic                      delta_ready_r;
  logic                      ok_r;
  logic        [        4:0] upper_shift;
  logic        [        4:0] lower_shift;

  assign upper_shift = norm_shift(upper_re_r, upper_im_r);
  assign lower_shift = norm_shift(lower_re_r, lower_im_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      vector_go_r     <= 1'b0;
      vector_second_r <= 1'b0;
      upper_vector_r  <= '0;
      lower_vector_r  <= '0;
      ok_r            <= 1'b0;
    end else begin
      vector_go_r     <= i_pass_done;
      vector_second_r <= vector_go_r;
      if (i_pass_done) begin
        upper_vector_r.re <= SAMPLE_W'(upper_re_r >>> upper_shift);
        upper_vector_r.im <= SAMPLE_W'(upper_im_r >>> upper_shift);
        lower_vector_r.re <= SAMPLE_W'(lower_re_r >>> lower_shift);
        lower_vector_r.im <= SAMPLE_W'(lower_im_r >>> lower_shift);
        ok_r              <= (upper_count_r != '0) && (lower_count_r != '0);
      end
    end
  end

  assign cordic_valid = vector_go_r || vector_second_r;
  assign cordic_tag   = vector_second_r;
  assign cordic_in    = vector_second_r ? lower_vector_r : upper_vector_r;

  // verilator lint_off PINCONNECTEMPTY
  cdm_cordic #(
      .DATA_W (SAMPLE_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (16),
      .TAG_W  (1)
  ) u_angle (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (cordic_valid),
      .i_vector(1'b1),
      .i_x     (cordic_in.re),
      .i_y     (cordic_in.im),
      .i_angle ('0),
      .i_tag   (cordic_tag),
      .o_valid (angle_valid),
      .o_x     (),
      .o_y     (),
      .o_angle (angle),
      .o_tag   (angle_tag)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_pass_start) begin
      upper_angle_r <= '0;
      delta_r       <= '0;
      delta_ready_r <= 1'b0;
    end else if (angle_valid) begin
      if (angle_tag == 1'b0) begin
        upper_angle_r <= angle;
      end else begin
        delta_r       <= upper_angle_r - angle;
        delta_ready_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reciprocal of the mean pilot distance
  // ---------------------------------------------------------------------------
  // D = S_upper/n_upper + S_lower/n_lower, so D*n_upper*n_lower is formed
  // without a division and its reciprocal is scaled back by n_upper*n_lower.
  localparam int unsigned PART_W = INDEX_W + COUNT_W8;
  localparam int unsigned PAIRS_W = 2 * COUNT_W8;
  localparam int unsigned PRODUCT_W = PAIRS_W + MANT_W;

  localparam int unsigned NIBBLE_W = COUNT_W8 / 2;
  localparam int unsigned HALF_PART_W = INDEX_W + NIBBLE_W;

  logic                   half_go_r;
  logic [HALF_PART_W-1:0] upper_low_r;
  logic [HALF_PART_W-1:0] upper_high_r;
  logic [HALF_PART_W-1:0] lower_low_r;
  logic [HALF_PART_W-1:0] lower_high_r;
  logic                   part_go_r;
  logic [     PART_W-1:0] upper_part_r;
  logic [     PART_W-1:0] lower_part_r;
  logic [    PAIRS_W-1:0] pairs_r;
  logic                   total_go_r;
  logic [           31:0] total_r;
  logic [    PAIRS_W-1:0] pairs_hold_r;
  logic                   recip_valid;
  logic [     MANT_W-1:0] recip_mant;
  logic [    SHIFT_W-1:0] recip_shift;
  logic                   scale_go_r;
  logic [  PRODUCT_W-1:0] scale_product_r;
  logic [    SHIFT_W-1:0] scale_shift_r;
  logic [    RECIP_W-1:0] inverse_r;
  logic                   inverse_ready_r;
  logic [  PRODUCT_W-1:0] inverse_wide;

  // Each index-count product is taken as two 20x4 halves and summed in the
  // next stage, because the whole 20x8 product left little of the cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      half_go_r    <= 1'b0;
      part_go_r    <= 1'b0;
      total_go_r   <= 1'b0;
      upper_low_r  <= '0;
      upper_high_r <= '0;
      lower_low_r  <= '0;
      lower_high_r <= '0;
      upper_part_r <= '0;
      lower_part_r <= '0;
      pairs_r      <= '0;
      total_r      <= '0;
      pairs_hold_r <= '0;
    end else begin
      half_go_r  <= i_pass_done;
      part_go_r  <= half_go_r;
      total_go_r <= part_go_r;
      if (i_pass_done) begin
        upper_low_r  <= upper_index_r * lower_count_r[NIBBLE_W-1:0];
        upper_high_r <= upper_index_r * lower_count_r[COUNT_W8-1:NIBBLE_W];
        lower_low_r  <= lower_index_r * upper_count_r[NIBBLE_W-1:0];
        lower_high_r <= lower_index_r * upper_count_r[COUNT_W8-1:NIBBLE_W];
        pairs_r      <= upper_count_r * lower_count_r;
      end
      if (half_go_r) begin
        upper_part_r <= PART_W'(upper_low_r) + (PART_W'(upper_high_r) << NIBBLE_W);
        lower_part_r <= PART_W'(lower_low_r) + (PART_W'(lower_high_r) << NIBBLE_W);
      end
      if (part_go_r) begin
        total_r      <= 32'(upper_part_r) + 32'(lower_part_r);
        pairs_hold_r <= pairs_r;
      end
    end
  end

  cdm_recip #(
      .USER_W(1)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(total_go_r),
      .i_value(total_r),
      .i_user (1'b0),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      // verilator lint_off PINCONNECTEMPTY
      .o_user ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // pairs_hold_r is stable for the whole reciprocal latency, because a pass
  // ends at most once per symbol.
  assign inverse_wide = (scale_shift_r < SHIFT_W'(SCALE_LOG2)) ? '1 :
                        scale_product_r >> (scale_shift_r - SHIFT_W'(SCALE_LOG2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_pass_start) begin
      scale_go_r      <= 1'b0;
      scale_product_r <= '0;
      scale_shift_r   <= '0;
      inverse_r       <= '0;
      inverse_ready_r <= 1'b0;
    end else begin
      scale_go_r <= recip_valid;
      if (recip_valid) begin
        scale_product_r <= pairs_hold_r * recip_mant;
        scale_shift_r   <= recip_shift;
      end
      if (scale_go_r) begin
        inverse_r <= (inverse_wide > PRODUCT_W'({RECIP_W{1'b1}})) ? '1 : RECIP_W'(inverse_wide);
        inverse_ready_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error
  // ---------------------------------------------------------------------------
  localparam int unsigned ERR_PRODUCT_W = ANGLE_W + RECIP_W + 1;

  logic                            multiply_go;
  logic                            multiply_done_r;
  logic                            result_go_r;
  logic signed [ERR_PRODUCT_W-1:0] error_product_r;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ERR_PRODUCT_W-1:0] error_rounded;
  // verilator lint_on UNUSEDSIGNAL

  assign multiply_go   = delta_ready_r && inverse_ready_r && !multiply_done_r;
  assign error_rounded = (error_product_r + ERR_PRODUCT_W'(2 ** 15)) >>> 16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_pass_start) begin
      multiply_done_r <= 1'b0;
      result_go_r     <= 1'b0;
      error_product_r <= '0;
    end else begin
      result_go_r <= multiply_go;
      if (multiply_go) begin
        multiply_done_r <= 1'b1;
        error_product_r <= ERR_PRODUCT_W'(delta_r) * $signed({1'b0, inverse_r});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_valid <= 1'b0;
      o_ok    <= 1'b0;
      o_error <= '0;
    end else begin
      o_valid <= result_go_r;
      if (result_go_r) begin
        o_ok    <= ok_r;
        o_error <= ERROR_W'(error_rounded);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_pass_done_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pass_done |=> !i_pass_done [* 32];
  endproperty
  a_pass_done_spacing :
  assert property (p_pass_done_spacing)
  else $error("cdm_trk_err: pass ends closer than the error pipeline");
`endif

endmodule
