// =============================================================================
// cdm_fe_farrow.sv : cubic Farrow resampler to twice the baseband rate
// =============================================================================

module cdm_fe_farrow
  import cdm_pkg::*;
  import cdm_fe_coef_pkg::*;
  import cdm_fe_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_valid,
    input  cplx_t                        i_data,
    input  bandwidth_e                   i_bandwidth,
    input  logic signed [SFO_WORD_W-1:0] i_sfo_word,
    input  logic                         i_sfo_update,
    output logic                         o_valid,
    output cplx_t                        o_data
);

  localparam int unsigned TAPS = 2 * FARROW_HALF;
  localparam int unsigned PRODUCTS = FARROW_POLY * FARROW_HALF;
  localparam int unsigned STEP_W = $clog2(PRODUCTS + 1);
  localparam int unsigned COEF_FRAC_W = 14;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned HALF_W = SAMPLE_W / 2;
  localparam int unsigned PART_W = SAMPLE_W + HALF_W + 1;
  localparam int unsigned TRIM_PART_W = SFO_WORD_W + HALF_W + 1;
  localparam int unsigned POS_W = 32;
  localparam int unsigned POS_FRAC_W = 30;
  localparam int unsigned TRIM_SHIFT = 8;
  localparam int unsigned OFFSET_FRAC_W = 16;
  localparam int unsigned ROUND_W = ACC_W - COEF_FRAC_W;
  localparam int unsigned TERM_SUM_W = ACC_W + 1 - OFFSET_FRAC_W;
  localparam int signed OUT_MAX = 2 ** (SAMPLE_W - 2) - 1;
  localparam int signed WORD_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam logic [POS_W-1:0] ONE = POS_W'(2 ** POS_FRAC_W);

  cplx_t                         line_r           [       TAPS];

  logic signed [ SFO_WORD_W-1:0] sfo_r;
  logic signed [   SAMPLE_W-1:0] nominal_q14_r;
  logic signed [      POS_W-1:0] nominal_q30_r;
  logic signed [TRIM_PART_W-1:0] trim_high_r;
  logic signed [TRIM_PART_W-1:0] trim_low_r;
  logic signed [      ACC_W-1:0] trim_r;
  logic        [      POS_W-1:0] step_r;
  logic        [      POS_W-1:0] position_r;

  logic        [     STEP_W-1:0] sub_step_r;
  logic        [            1:0] sub_power;
  logic        [            1:0] sub_pair;
  logic        [            2:0] right_index;
  logic        [            2:0] left_index;
  cplx_t                         pre_r;
  logic signed [   SAMPLE_W-1:0] coef_r;
  logic                          pre_valid_r;
  logic                          pre_first_r;
  logic                          pre_last_r;
  logic        [            1:0] pre_power_r;
  logic signed [     PART_W-1:0] part_high_re_r;
  logic signed [     PART_W-1:0] part_high_im_r;
  logic signed [     PART_W-1:0] part_low_re_r;
  logic signed [     PART_W-1:0] part_low_im_r;
  logic                          part_valid_r;
  logic                          part_first_r;
  logic                          part_last_r;
  logic        [            1:0] part_power_r;
  logic signed [      ACC_W-1:0] product_re_r;
  logic signed [      ACC_W-1:0] product_im_r;
  logic                          product_valid_r;
  logic                          product_first_r;
  logic                          product_last_r;
  logic        [            1:0] product_power_r;
  logic signed [      ACC_W-1:0] acc_re_r;
  logic signed [      ACC_W-1:0] acc_im_r;
  logic                          acc_done_r;
  logic        [            1:0] acc_power_r;
  logic signed [    ROUND_W-1:0] round_re_r;
  logic signed [    ROUND_W-1:0] round_im_r;
  logic                          round_done_r;
  logic        [            1:0] round_power_r;
  cplx_t                         poly_next_r      [FARROW_POLY];
  logic                          poly_done_r;
  cplx_t                         poly_hold_r      [FARROW_POLY];
  logic                          hold_full_r;
  cplx_t                         poly_r           [FARROW_POLY];

  horner_e                       horner_r;
  logic                          result_r;
  logic signed [   SAMPLE_W-1:0] offset_r;
  logic                          horner_im;
  logic signed [   SAMPLE_W-1:0] horner_operand;
  logic signed [      ACC_W-1:0] horner_product_r;
  logic signed [   SAMPLE_W-1:0] horner_add;
  logic signed [ TERM_SUM_W-1:0] term_sum_r;
  cplx_t                         term_r;


  // ---------------------------------------------------------------------------
  // Step per output
  // ---------------------------------------------------------------------------
  // step = nominal * (1 - sfo * 2^-24), with the trim product formed from a
  // 14-bit copy of the nominal step. The bandwidth comes straight from a
  // register of the control unit, so the nominal steps are registered before
  // the multiply. The trim product takes two clocks, partial products on the
  // high and low bytes of the nominal step and then their sum.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sfo_r         <= '0;
      nominal_q14_r <= STEP_Q14[0];
      nominal_q30_r <= STEP_Q30[0];
      trim_high_r   <= '0;
      trim_low_r    <= '0;
      trim_r        <= '0;
      step_r        <= STEP_Q30[0];
    end else begin
      if (i_sfo_update) begin
        sfo_r <= i_sfo_word;
      end
      nominal_q14_r <= STEP_Q14[i_bandwidth];
      nominal_q30_r <= STEP_Q30[i_bandwidth];
      trim_high_r   <= $signed(nominal_q14_r[SAMPLE_W-1:HALF_W]) * sfo_r;
      trim_low_r    <= $signed({1'b0, nominal_q14_r[HALF_W-1:0]}) * sfo_r;
      trim_r        <= (ACC_W'(trim_high_r) <<< HALF_W) + ACC_W'(trim_low_r);
      step_r        <= POS_W'(nominal_q30_r) - POS_W'(trim_r >>> TRIM_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line, newest at index 0
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      line_r <= '{default: '0};
    end else if (i_valid) begin
      line_r[0] <= i_data;
      for (int i = 1; i < TAPS; i++) begin
        line_r[i] <= line_r[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Polynomial branches, symmetric pre-add
  // ---------------------------------------------------------------------------
  // Branch j pairs tap p+1 with tap -p, added for even j and subtracted for
  // odd j. The line is read on the 16 clocks after an input.
  assign sub_power = 2'((sub_step_r - STEP_W'(1)) >> 2);
  assign sub_pair = 2'(sub_step_r - STEP_W'(1));
  assign right_index = 3'(FARROW_HALF - 1) - 3'(sub_pair);
  assign left_index = 3'(FARROW_HALF) + 3'(sub_pair);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sub_step_r  <= '0;
      pre_r       <= '0;
      coef_r      <= '0;
      pre_valid_r <= 1'b0;
      pre_first_r <= 1'b0;
      pre_last_r  <= 1'b0;
      pre_power_r <= '0;
    end else begin
      pre_valid_r <= 1'b0;
      if (i_valid) begin
        sub_step_r <= STEP_W'(1);
      end else if (sub_step_r != '0) begin
        if (sub_power[0]) begin
          pre_r.re <= line_r[right_index].re - line_r[left_index].re;
          pre_r.im <= line_r[right_index].im - line_r[left_index].im;
        end else begin
          pre_r.re <= line_r[right_index].re + line_r[left_index].re;
          pre_r.im <= line_r[right_index].im + line_r[left_index].im;
        end
        coef_r      <= FARROW_COEF[sub_power][sub_pair];
        pre_valid_r <= 1'b1;
        pre_first_r <= (sub_pair == 2'd0);
        pre_last_r  <= (sub_pair == 2'(FARROW_HALF - 1));
        pre_power_r <= sub_power;
        sub_step_r  <= (sub_step_r == STEP_W'(PRODUCTS)) ? '0 : sub_step_r + STEP_W'(1);
      end
    end
  end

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
      part_power_r    <= '0;
      product_re_r    <= '0;
      product_im_r    <= '0;
      product_valid_r <= 1'b0;
      product_first_r <= 1'b0;
      product_last_r  <= 1'b0;
      product_power_r <= '0;
      acc_re_r        <= '0;
      acc_im_r        <= '0;
      acc_done_r      <= 1'b0;
      acc_power_r     <= '0;
    end else begin
      part_valid_r <= pre_valid_r;
      part_first_r <= pre_first_r;
      part_last_r  <= pre_last_r;
      part_power_r <= pre_power_r;
      if (pre_valid_r) begin
        part_high_re_r <= pre_r.re * $signed(coef_r[SAMPLE_W-1:HALF_W]);
        part_high_im_r <= pre_r.im * $signed(coef_r[SAMPLE_W-1:HALF_W]);
        part_low_re_r  <= pre_r.re * $signed({1'b0, coef_r[HALF_W-1:0]});
        part_low_im_r  <= pre_r.im * $signed({1'b0, coef_r[HALF_W-1:0]});
      end
      product_valid_r <= part_valid_r;
      product_first_r <= part_first_r;
      product_last_r  <= part_last_r;
      product_power_r <= part_power_r;
      if (part_valid_r) begin
        product_re_r <= (ACC_W'(part_high_re_r) <<< HALF_W) + ACC_W'(part_low_re_r);
        product_im_r <= (ACC_W'(part_high_im_r) <<< HALF_W) + ACC_W'(part_low_im_r);
      end
      acc_done_r  <= product_valid_r && product_last_r;
      acc_power_r <= product_power_r;
      if (product_valid_r) begin
        acc_re_r <= (product_first_r ? '0 : acc_re_r) + product_re_r;
        acc_im_r <= (product_first_r ? '0 : acc_im_r) + product_im_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      round_re_r    <= '0;
      round_im_r    <= '0;
      round_done_r  <= 1'b0;
      round_power_r <= '0;
      poly_next_r   <= '{default: '0};
      poly_done_r   <= 1'b0;
    end else begin
      round_done_r  <= acc_done_r;
      round_power_r <= acc_power_r;
      if (acc_done_r) begin
        round_re_r <= ROUND_W'((acc_re_r + ACC_W'(2 ** (COEF_FRAC_W - 1))) >>> COEF_FRAC_W);
        round_im_r <= ROUND_W'((acc_im_r + ACC_W'(2 ** (COEF_FRAC_W - 1))) >>> COEF_FRAC_W);
      end

      poly_done_r <= round_done_r && (round_power_r == 2'(FARROW_POLY - 1));
      if (round_done_r) begin
        poly_next_r[round_power_r].re <= saturate(ACC_W'(round_re_r), WORD_MAX);
        poly_next_r[round_power_r].im <= saturate(ACC_W'(round_im_r), WORD_MAX);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output placement and Horner evaluation
  // ---------------------------------------------------------------------------
  // Each input moves the position back by one sample. An output is placed
  // while the position is below one, so two outputs can follow one input.
  // A complete set of branches waits in poly_hold_r until the evaluations of
  // the previous set end, because two evaluations take longer than an input
  // slot.
  //
  // A Horner step takes three clocks, multiply, add and limit, and the two
  // components run one clock apart through the same multiplier.
  assign horner_im = (horner_r == HORNER_C1) || (horner_r == HORNER_C4) || (horner_r == HORNER_C7);
  assign horner_operand = horner_im ? term_r.im : term_r.re;

  always_comb begin
    unique case (horner_r)
      HORNER_C1: horner_add = poly_r[2].re;
      HORNER_C2: horner_add = poly_r[2].im;
      HORNER_C4: horner_add = poly_r[1].re;
      HORNER_C5: horner_add = poly_r[1].im;
      HORNER_C7: horner_add = poly_r[0].re;
      HORNER_C8: horner_add = poly_r[0].im;
      default:   horner_add = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      poly_hold_r <= '{default: '0};
      hold_full_r <= 1'b0;
    end else begin
      if (poly_done_r) begin
        poly_hold_r <= poly_next_r;
        hold_full_r <= 1'b1;
      end else if (horner_r == HORNER_IDLE) begin
        hold_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      horner_product_r <= '0;
      term_sum_r       <= '0;
    end else begin
      horner_product_r <= horner_operand * offset_r;
      term_sum_r <= TERM_SUM_W'(((ACC_W + 1)'(horner_product_r) + (ACC_W + 1)'($signed(
          {horner_add, 16'h8000}
      ))) >>> OFFSET_FRAC_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      poly_r     <= '{default: '0};
      position_r <= ONE;
      horner_r   <= HORNER_IDLE;
      result_r   <= 1'b0;
      offset_r   <= '0;
      term_r     <= '0;
      o_valid    <= 1'b0;
      o_data     <= '0;
    end else begin
      o_valid <= 1'b0;
      unique case (horner_r)
        HORNER_IDLE: begin
          if (hold_full_r) begin
            poly_r     <= poly_hold_r;
            position_r <= position_r - ONE;
            horner_r   <= HORNER_LOAD;
            result_r   <= 1'b0;
          end
        end
        HORNER_LOAD: begin
          if (result_r) begin
            o_valid   <= 1'b1;
            o_data.re <= saturate(ACC_W'(term_r.re), OUT_MAX);
            o_data.im <= saturate(ACC_W'(term_r.im), OUT_MAX);
          end
          if (position_r < ONE) begin
            // offset from the centre of the interval, -1/2 to +1/2
            offset_r   <= {~position_r[POS_FRAC_W-1], position_r[POS_FRAC_W-2-:OFFSET_FRAC_W-1]};
            term_r     <= poly_r[3];
            position_r <= position_r + step_r;
            horner_r   <= HORNER_C0;
          end else begin
            horner_r <= HORNER_IDLE;
          end
        end
        HORNER_C2, HORNER_C5, HORNER_C8: begin
          term_r.re <= saturate(ACC_W'(term_sum_r), WORD_MAX);
          horner_r  <= horner_e'(horner_r + 4'd1);
        end
        HORNER_C3, HORNER_C6: begin
          term_r.im <= saturate(ACC_W'(term_sum_r), WORD_MAX);
          horner_r  <= horner_e'(horner_r + 4'd1);
        end
        HORNER_C9: begin
          term_r.im <= saturate(ACC_W'(term_sum_r), WORD_MAX);
          horner_r  <= HORNER_LOAD;
          result_r  <= 1'b1;
        end
        HORNER_C0, HORNER_C1, HORNER_C4, HORNER_C7: begin
          horner_r <= horner_e'(horner_r + 4'd1);
        end
        default: begin
          horner_r <= HORNER_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_input_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> sub_step_r == '0)
  else $error("cdm_fe_farrow: input arrived during the branch sequence");

  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) poly_done_r |-> !hold_full_r)
  else $error("cdm_fe_farrow: branches replaced before their evaluation");

  a_position_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) position_r < 3 * ONE)
  else $error("cdm_fe_farrow: position out of range");
`endif

endmodule
