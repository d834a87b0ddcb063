// =============================================================================
// cdm_trk_err.sv : sampling error from the half-band pilot sums
// =============================================================================

module cdm_trk_err
  import cdm_pkg::*;
#(
    parameter int unsigned SUM_W   = 32,
    parameter int unsigned ERROR_W = 20,
    parameter int unsigned ANGLE_W = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_clear,
    input  logic        [DET_SHIFT_W-1:0] i_car_acc_log2,
    input  logic        [DET_SHIFT_W-1:0] i_sam_acc_log2,
    input  logic                          i_car_commit,
    input  logic                          i_sam_commit,
    input  logic                          i_pass_start,
    input  logic                          i_product_valid,
    input  logic signed [      SUM_W-1:0] i_product_re,
    input  logic signed [      SUM_W-1:0] i_product_im,
    input  logic signed [      BIN_W-1:0] i_product_centred,
    input  logic                          i_pass_done,
    output logic                          o_valid,
    output logic                          o_ok,
    output logic signed [    ERROR_W-1:0] o_error,
    output logic signed [    ERROR_W-1:0] o_error_acc,
    output logic signed [    ANGLE_W-1:0] o_car_acc
);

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
  logic signed [   SUM_W-1:0] full_re_r;
  logic signed [   SUM_W-1:0] full_im_r;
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
      full_re_r     <= '0;
      full_im_r     <= '0;
    end else if (i_product_valid) begin
      full_re_r <= full_re_r + i_product_re;
      full_im_r <= full_im_r + i_product_im;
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
  // Accumulated sums
  // ---------------------------------------------------------------------------
  // Each sum keeps A <- A + (S - A)*2^-a over the passes that the loops take.
  // The candidate of every pass is formed at its end and kept only when the
  // loop commits the pass, which it decides after the errors have arrived.
  typedef enum logic [1:0] {
    SUM_UPPER,
    SUM_LOWER,
    SUM_FULL
  } sum_e;

  localparam int unsigned SUMS = 3;

  logic                          acc_diff_go_r;
  logic                          acc_ready_r;
  logic signed [      SUM_W-1:0] pass_re       [SUMS];
  logic signed [      SUM_W-1:0] pass_im       [SUMS];
  logic signed [        SUM_W:0] acc_diff_re_r [SUMS];
  logic signed [        SUM_W:0] acc_diff_im_r [SUMS];
  logic signed [      SUM_W-1:0] acc_re_r      [SUMS];
  logic signed [      SUM_W-1:0] acc_im_r      [SUMS];
  logic signed [      SUM_W-1:0] candidate_re_r[SUMS];
  logic signed [      SUM_W-1:0] candidate_im_r[SUMS];
  logic        [DET_SHIFT_W-1:0] acc_shift     [SUMS];

  assign pass_re[SUM_UPPER]   = upper_re_r;
  assign pass_im[SUM_UPPER]   = upper_im_r;
  assign pass_re[SUM_LOWER]   = lower_re_r;
  assign pass_im[SUM_LOWER]   = lower_im_r;
  assign pass_re[SUM_FULL]    = full_re_r;
  assign pass_im[SUM_FULL]    = full_im_r;
  assign acc_shift[SUM_UPPER] = i_sam_acc_log2;
  assign acc_shift[SUM_LOWER] = i_sam_acc_log2;
  assign acc_shift[SUM_FULL]  = i_car_acc_log2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_clear) begin
      acc_diff_go_r <= 1'b0;
      acc_ready_r   <= 1'b0;
      for (int sum = 0; sum < SUMS; sum++) begin
        acc_diff_re_r[sum]  <= '0;
        acc_diff_im_r[sum]  <= '0;
        acc_re_r[sum]       <= '0;
        acc_im_r[sum]       <= '0;
        candidate_re_r[sum] <= '0;
        candidate_im_r[sum] <= '0;
      end
    end else begin
      acc_diff_go_r <= i_pass_done;
      acc_ready_r   <= acc_diff_go_r;
      for (int sum = 0; sum < SUMS; sum++) begin
        if (i_pass_done) begin
          acc_diff_re_r[sum] <= (SUM_W + 1)'(pass_re[sum]) - (SUM_W + 1)'(acc_re_r[sum]);
          acc_diff_im_r[sum] <= (SUM_W + 1)'(pass_im[sum]) - (SUM_W + 1)'(acc_im_r[sum]);
        end
        if (acc_diff_go_r) begin
          candidate_re_r[sum] <= SUM_W'((SUM_W + 1)'(acc_re_r[sum]) +
                                        (acc_diff_re_r[sum] >>> acc_shift[sum]));
          candidate_im_r[sum] <= SUM_W'((SUM_W + 1)'(acc_im_r[sum]) +
                                        (acc_diff_im_r[sum] >>> acc_shift[sum]));
        end
      end
      if (i_sam_commit) begin
        acc_re_r[SUM_UPPER] <= candidate_re_r[SUM_UPPER];
        acc_im_r[SUM_UPPER] <= candidate_im_r[SUM_UPPER];
        acc_re_r[SUM_LOWER] <= candidate_re_r[SUM_LOWER];
        acc_im_r[SUM_LOWER] <= candidate_im_r[SUM_LOWER];
      end
      if (i_car_commit) begin
        acc_re_r[SUM_FULL] <= candidate_re_r[SUM_FULL];
        acc_im_r[SUM_FULL] <= candidate_im_r[SUM_FULL];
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

  typedef enum logic [2:0] {
    VECTOR_UPPER,
    VECTOR_LOWER,
    VECTOR_ACC_UPPER,
    VECTOR_ACC_LOWER,
    VECTOR_ACC_FULL
  } vector_e;

  logic                      vector_go_r;
  logic                      vector_second_r;
  cplx_t                     upper_vector_r;
  cplx_t                     lower_vector_r;
  logic        [        2:0] acc_issue_r;
  cplx_t                     acc_vector_r      [SUMS];
  logic                      cordic_valid;
  vector_e                   cordic_tag;
  cplx_t                     cordic_in;
  logic                      angle_valid;
  logic        [        2:0] angle_tag;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [ANGLE_W-1:0] upper_angle_r;
  logic signed [ANGLE_W-1:0] delta_r;
  logic                      delta_ready_r;
  logic signed [ANGLE_W-1:0] acc_upper_angle_r;
  logic signed [ANGLE_W-1:0] delta_acc_r;
  logic                      delta_acc_ready_r;
  logic signed [ANGLE_W-1:0] car_acc_r;
  logic                      car_acc_ready_r;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acc_issue_r <= '0;
      for (int sum = 0; sum < SUMS; sum++) begin
        acc_vector_r[sum] <= '0;
      end
    end else begin
      acc_issue_r <= {acc_issue_r[1:0], acc_ready_r};
      if (acc_ready_r) begin
        for (int sum = 0; sum < SUMS; sum++) begin
          acc_vector_r[sum].re <= SAMPLE_W'(candidate_re_r[sum] >>> norm_shift(
              candidate_re_r[sum], candidate_im_r[sum]
          ));
          acc_vector_r[sum].im <= SAMPLE_W'(candidate_im_r[sum] >>> norm_shift(
              candidate_re_r[sum], candidate_im_r[sum]
          ));
        end
      end
    end
  end

  // The five vectors of a pass enter the CORDIC on five clocks in a row
  assign cordic_valid = vector_go_r || vector_second_r || (acc_issue_r != '0);

  always_comb begin
    cordic_tag = VECTOR_UPPER;
    cordic_in  = upper_vector_r;
    if (vector_second_r) begin
      cordic_tag = VECTOR_LOWER;
      cordic_in  = lower_vector_r;
    end else if (acc_issue_r[0]) begin
      cordic_tag = VECTOR_ACC_UPPER;
      cordic_in  = acc_vector_r[SUM_UPPER];
    end else if (acc_issue_r[1]) begin
      cordic_tag = VECTOR_ACC_LOWER;
      cordic_in  = acc_vector_r[SUM_LOWER];
    end else if (acc_issue_r[2]) begin
      cordic_tag = VECTOR_ACC_FULL;
      cordic_in  = acc_vector_r[SUM_FULL];
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  cdm_cordic #(
      .DATA_W (SAMPLE_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (16),
      .TAG_W  (3)
  ) u_angle (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (cordic_valid),
      .i_vector(1'b1),
      .i_x     (cordic_in.re),
      .i_y     (cordic_in.im),
      .i_angle ('0),
      .i_tag   (3'(cordic_tag)),
      .o_valid (angle_valid),
      .o_x     (),
      .o_y     (),
      .o_angle (angle),
      .o_tag   (angle_tag)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_pass_start) begin
      upper_angle_r     <= '0;
      delta_r           <= '0;
      delta_ready_r     <= 1'b0;
      acc_upper_angle_r <= '0;
      delta_acc_r       <= '0;
      delta_acc_ready_r <= 1'b0;
      car_acc_r         <= '0;
      car_acc_ready_r   <= 1'b0;
    end else if (angle_valid) begin
      unique case (vector_e'(angle_tag))
        VECTOR_UPPER:     upper_angle_r <= angle;
        VECTOR_LOWER: begin
          delta_r       <= upper_angle_r - angle;
          delta_ready_r <= 1'b1;
        end
        VECTOR_ACC_UPPER: acc_upper_angle_r <= angle;
        VECTOR_ACC_LOWER: begin
          delta_acc_r       <= acc_upper_angle_r - angle;
          delta_acc_ready_r <= 1'b1;
        end
        default: begin
          car_acc_r       <= angle;
          car_acc_ready_r <= 1'b1;
        end
      endcase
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
  logic signed [ERR_PRODUCT_W-1:0] acc_product_r;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ERR_PRODUCT_W-1:0] error_rounded;
  logic signed [ERR_PRODUCT_W-1:0] acc_rounded;
  // verilator lint_on UNUSEDSIGNAL

  assign multiply_go = delta_ready_r && delta_acc_ready_r && car_acc_ready_r && inverse_ready_r &&
                       !multiply_done_r;
  assign error_rounded = (error_product_r + ERR_PRODUCT_W'(2 ** 15)) >>> 16;
  assign acc_rounded = (acc_product_r + ERR_PRODUCT_W'(2 ** 15)) >>> 16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_pass_start) begin
      multiply_done_r <= 1'b0;
      result_go_r     <= 1'b0;
      error_product_r <= '0;
      acc_product_r   <= '0;
    end else begin
      result_go_r <= multiply_go;
      if (multiply_go) begin
        multiply_done_r <= 1'b1;
        error_product_r <= ERR_PRODUCT_W'(delta_r) * $signed({1'b0, inverse_r});
        acc_product_r   <= ERR_PRODUCT_W'(delta_acc_r) * $signed({1'b0, inverse_r});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_valid     <= 1'b0;
      o_ok        <= 1'b0;
      o_error     <= '0;
      o_error_acc <= '0;
      o_car_acc   <= '0;
    end else begin
      o_valid <= result_go_r;
      if (result_go_r) begin
        o_ok        <= ok_r;
        o_error     <= ERROR_W'(error_rounded);
        o_error_acc <= ERROR_W'(acc_rounded);
        o_car_acc   <= car_acc_r;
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

  // A commit takes the candidate of the last pass, so it must not meet the
  // clocks in which the next candidate is formed.
  property p_commit_apart_from_candidate;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
      (i_car_commit || i_sam_commit) |-> !acc_diff_go_r;
  endproperty
  a_commit_apart_from_candidate :
  assert property (p_commit_apart_from_candidate)
  else $error("cdm_trk_err: commit while the next candidate is formed");
`endif

endmodule
