// =============================================================================
// cdm_acq_read.sv : correlator centroid in the window frame
// =============================================================================

module cdm_acq_read
  import cdm_pkg::*;
  import cdm_acq_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic        [           3:0] i_log2,
    input  logic                         i_timing_valid,
    input  logic        [BB_COUNT_W-1:0] i_timing_count,
    input  mode_e                        i_timing_mode,
    input  guard_e                       i_timing_guard,
    input  logic        [FFT_ADDR_W-1:0] i_win_shift,
    input  logic                         i_valid,
    input  logic        [     HYP_W-1:0] i_hyp,
    input  logic signed [   GAMMA_W-1:0] i_re,
    input  logic        [BB_COUNT_W-1:0] i_count,
    output centroid_t                    o_centroid
);

  localparam int unsigned REL_W = 16;
  localparam int unsigned LEVEL_W = 16;
  localparam int unsigned LEVEL_SHIFT = 2;
  localparam int unsigned PRODUCT_W = REL_W + LEVEL_W;
  localparam int unsigned MOMENT_W = 56;
  localparam int unsigned WEIGHT_W = 40;
  localparam int unsigned HALF_MOMENT_W = MOMENT_W / 2;
  localparam int unsigned LOW_WEIGHT_W = 24;
  localparam int unsigned DIVISOR_W = 16;
  localparam int unsigned QUOTIENT_W = FFT_ADDR_W;
  localparam int unsigned SYMBOL_W = 9;
  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = LEVEL_W'(2 ** (LEVEL_W - 1) - 1);

  // ---------------------------------------------------------------------------
  // Locked geometry
  // ---------------------------------------------------------------------------
  // The origin is the last sample of a window as acquisition placed it. A path
  // whose useful part starts with that window peaks there, so a delay d peaks
  // d samples after it. The frame of one symbol runs from Ng/2 - T/2 to
  // Ng/2 + T/2 - 1 about its origin. The origin does not follow the window
  // moves of tracking, so the sums are not disturbed by them. The centroid is
  // taken into the frame of the window by adding W at the end of the gather.
  logic                  locked_r;
  logic [     HYP_W-1:0] hyp_r;
  logic [BB_COUNT_W-1:0] origin_r;
  logic [     POS_W-1:0] useful;
  logic [     POS_W-1:0] guard;
  logic [     POS_W-1:0] period;
  logic [     POS_W-1:0] frame_end;
  logic [     POS_W-1:0] frame_length;

  assign useful       = useful_length(hyp_r);
  assign guard        = guard_length(hyp_r);
  assign period       = period_length(hyp_r);
  assign frame_end    = (guard >> 1) + (period >> 1);
  assign frame_length = period;

  // ---------------------------------------------------------------------------
  // Sample position
  // ---------------------------------------------------------------------------
  logic                         take_r;
  logic signed [BB_COUNT_W-1:0] rel_r;
  logic signed [   GAMMA_W-1:0] re_r;
  logic                         advance;
  logic                         in_frame;
  logic                         started_r;
  logic signed [     REL_W-1:0] shift_frame_r;
  logic signed [     REL_W-1:0] shift_now;
  logic        [  SYMBOL_W-1:0] symbols_r;
  logic                         gather_end;
  logic                         behind;

  // Half of 8K's Nu does not fit an FFT address, so compare at POS_W
  assign shift_now = (POS_W'(i_win_shift) > (useful >> 1)) ? $signed(
      REL_W'(i_win_shift)
  ) - $signed(
      REL_W'(useful)
  ) : $signed(
      REL_W'(i_win_shift)
  );
  assign advance = take_r && (rel_r >= $signed(BB_COUNT_W'(frame_end)));
  assign in_frame = take_r && !advance && (rel_r >= $signed(
      BB_COUNT_W'(frame_end)
  ) - $signed(
      BB_COUNT_W'(frame_length)
  ));
  assign behind = rel_r >= $signed(BB_COUNT_W'(frame_end) + BB_COUNT_W'(period));
  assign gather_end = advance && started_r && (32'(symbols_r) + 1 >= (32'(1) << i_log2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_timing_valid) begin
      take_r <= 1'b0;
    end else begin
      take_r <= locked_r && i_valid && (i_hyp == hyp_r);
    end
    rel_r <= $signed(i_count - origin_r);
    re_r  <= i_re;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      locked_r      <= 1'b0;
      hyp_r         <= '0;
      origin_r      <= '0;
      started_r     <= 1'b0;
      shift_frame_r <= '0;
      symbols_r     <= '0;
    end else if (i_timing_valid) begin
      locked_r <= 1'b1;
      hyp_r <= {i_timing_mode == MODE_8K, 2'(i_timing_guard)};
      origin_r <= i_timing_count + BB_COUNT_W'(useful_length(
          {i_timing_mode == MODE_8K, 2'b00}
      )) - 1'b1;
      started_r <= 1'b0;
      symbols_r <= '0;
    end else if (advance) begin
      origin_r      <= origin_r + BB_COUNT_W'(period);
      started_r     <= (started_r || !behind) && (i_log2 != '0);
      shift_frame_r <= shift_now;
      if (!started_r || gather_end || i_log2 == '0) begin
        symbols_r <= '0;
      end else begin
        symbols_r <= symbols_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Moment and weight
  // ---------------------------------------------------------------------------
  // The real part of the window correlation weighs the delay. Noise and data
  // cross terms average out of both sums, so no floor is subtracted. Each sum
  // is added in two halves on consecutive clocks.
  logic                                      pos_valid_r;
  logic signed [                  REL_W-1:0] pos_r;
  logic signed [                LEVEL_W-1:0] level_r;
  logic signed [                GAMMA_W-1:0] level_wide;
  logic                                      prod_valid_r;
  logic signed [              PRODUCT_W-1:0] product_r;
  logic signed [                LEVEL_W-1:0] addend_r;
  logic                                      high_valid_r;
  logic        [          HALF_MOMENT_W-1:0] moment_low_r;
  logic signed [          HALF_MOMENT_W-1:0] moment_high_r;
  logic        [           LOW_WEIGHT_W-1:0] weight_low_r;
  logic signed [  WEIGHT_W-LOW_WEIGHT_W-1:0] weight_high_r;
  logic                                      moment_carry_r;
  logic                                      weight_carry_r;
  logic                                      addend_negative_r;
  logic signed [PRODUCT_W-HALF_MOMENT_W-1:0] product_high_r;
  logic        [            HALF_MOMENT_W:0] moment_low_sum;
  logic        [             LOW_WEIGHT_W:0] weight_low_sum;
  logic                                      sums_clear;
  logic signed [               MOMENT_W-1:0] moment;
  logic signed [               WEIGHT_W-1:0] weight;

  assign level_wide = re_r >>> LEVEL_SHIFT;
  assign moment_low_sum = {1'b0, moment_low_r} + {1'b0, HALF_MOMENT_W'(product_r)};
  assign weight_low_sum = {1'b0, weight_low_r} + {1'b0, LOW_WEIGHT_W'(addend_r)};
  assign moment = {moment_high_r, moment_low_r};
  assign weight = {weight_high_r, weight_low_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_timing_valid || sums_clear) begin
      pos_valid_r       <= 1'b0;
      pos_r             <= '0;
      level_r           <= '0;
      prod_valid_r      <= 1'b0;
      product_r         <= '0;
      addend_r          <= '0;
      high_valid_r      <= 1'b0;
      moment_low_r      <= '0;
      moment_high_r     <= '0;
      weight_low_r      <= '0;
      weight_high_r     <= '0;
      moment_carry_r    <= 1'b0;
      weight_carry_r    <= 1'b0;
      addend_negative_r <= 1'b0;
      product_high_r    <= '0;
    end else begin
      // Delay from the origin and weight
      pos_valid_r <= in_frame && started_r;
      pos_r       <= REL_W'(rel_r);
      if (level_wide > GAMMA_W'(LEVEL_MAX)) begin
        level_r <= LEVEL_MAX;
      end else if (level_wide < -GAMMA_W'(LEVEL_MAX)) begin
        level_r <= -LEVEL_MAX;
      end else begin
        level_r <= LEVEL_W'(level_wide);
      end

      prod_valid_r <= pos_valid_r;
      product_r    <= pos_r * level_r;
      addend_r     <= level_r;

      // Low halves
      high_valid_r <= prod_valid_r;
      if (prod_valid_r) begin
        moment_low_r      <= moment_low_sum[HALF_MOMENT_W-1:0];
        moment_carry_r    <= moment_low_sum[HALF_MOMENT_W];
        product_high_r    <= product_r[PRODUCT_W-1:HALF_MOMENT_W];
        weight_low_r      <= weight_low_sum[LOW_WEIGHT_W-1:0];
        weight_carry_r    <= weight_low_sum[LOW_WEIGHT_W];
        addend_negative_r <= addend_r[LEVEL_W-1];
      end

      // High halves
      if (high_valid_r) begin
        moment_high_r <= moment_high_r + HALF_MOMENT_W'(product_high_r) +
                         HALF_MOMENT_W'(moment_carry_r);
        weight_high_r <= weight_high_r + (addend_negative_r ? '1 : '0) +
                         (WEIGHT_W - LOW_WEIGHT_W)'(weight_carry_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gather end
  // ---------------------------------------------------------------------------
  // The sums close at the first sample past the last frame, after the two
  // add stages of the previous sample have settled.
  logic                       close_r;
  logic                       gathered_r;
  logic signed [MOMENT_W-1:0] moment_close_r;
  logic signed [WEIGHT_W-1:0] weight_close_r;
  logic signed [   REL_W-1:0] shift_close_r;

  assign sums_clear = close_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_timing_valid) begin
      close_r        <= 1'b0;
      gathered_r     <= 1'b0;
      moment_close_r <= '0;
      weight_close_r <= '0;
      shift_close_r  <= '0;
    end else begin
      close_r    <= gather_end || (advance && !started_r);
      gathered_r <= gather_end;
      if (gather_end) begin
        moment_close_r <= moment;
        weight_close_r <= weight;
        shift_close_r  <= shift_frame_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Centroid
  // ---------------------------------------------------------------------------
  // The weight is normalized to 16 bits and the moment with it. The quotient
  // is found one bit a clock, once per gather, and rounded to nearest.
  function automatic logic [5:0] leading_one(input logic [WEIGHT_W-1:0] value);
    logic [5:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < WEIGHT_W; bit_index++) begin
      if (value[bit_index]) position = 6'(bit_index);
    end
    return position;
  endfunction

  localparam int unsigned DIVIDEND_W = DIVISOR_W + QUOTIENT_W + 1;
  localparam int unsigned STEP_W = 4;

  logic                  norm_go_r;
  logic                  divide_r;
  logic [    STEP_W-1:0] step_r;
  logic [           5:0] weight_top;
  logic [           5:0] norm_shift_r;
  logic                  negative_r;
  logic                  usable_r;
  logic [ DIVISOR_W-1:0] divisor_r;
  logic [  MOMENT_W-1:0] magnitude_r;
  logic [DIVIDEND_W-1:0] remainder_r;
  logic [QUOTIENT_W-1:0] quotient_r;
  logic [DIVIDEND_W-1:0] trial;
  logic [  MOMENT_W-1:0] magnitude_norm;
  logic [QUOTIENT_W-1:0] quotient_final;

  assign weight_top     = leading_one(weight_close_r);
  assign trial          = DIVIDEND_W'(divisor_r) << step_r;
  assign magnitude_norm = magnitude_r >> norm_shift_r;
  assign quotient_final = (remainder_r >= trial) ? quotient_r | QUOTIENT_W'(1) : quotient_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_timing_valid) begin
      norm_go_r    <= 1'b0;
      divide_r     <= 1'b0;
      step_r       <= '0;
      norm_shift_r <= '0;
      negative_r   <= 1'b0;
      usable_r     <= 1'b0;
      divisor_r    <= '0;
      magnitude_r  <= '0;
      remainder_r  <= '0;
      quotient_r   <= '0;
      o_centroid   <= '0;
    end else begin
      o_centroid.valid <= 1'b0;
      norm_go_r        <= gathered_r && (weight_close_r > 0);
      if (close_r) begin
        norm_shift_r <= (weight_top > 6'(DIVISOR_W - 1)) ? weight_top - 6'(DIVISOR_W - 1) : '0;
        negative_r <= moment_close_r < 0;
        magnitude_r  <= (moment_close_r < 0) ? MOMENT_W'(-moment_close_r) : MOMENT_W'(moment_close_r);
      end
      if (norm_go_r) begin
        divisor_r <= DIVISOR_W'(weight_close_r >>> norm_shift_r);
        usable_r <= magnitude_norm < (MOMENT_W'(weight_close_r >>> norm_shift_r) << QUOTIENT_W);
        remainder_r <= DIVIDEND_W'(magnitude_norm) + DIVIDEND_W'(weight_close_r >>> (norm_shift_r + 1));
        quotient_r <= '0;
        step_r <= STEP_W'(QUOTIENT_W - 1);
        divide_r <= 1'b1;
      end else if (divide_r) begin
        if (remainder_r >= trial) begin
          remainder_r <= remainder_r - trial;
          quotient_r  <= quotient_r | (QUOTIENT_W'(1) << step_r);
        end
        if (step_r == '0) begin
          divide_r <= 1'b0;
        end else begin
          step_r <= step_r - 1'b1;
        end
      end
      if (divide_r && step_r == '0 && usable_r) begin
        o_centroid.valid <= 1'b1;
        o_centroid.shift <= (FFT_ADDR_W + 1)'(shift_close_r);
        o_centroid.value <= negative_r ? (FFT_ADDR_W + 1)'(shift_close_r - $signed(
            REL_W'(quotient_final)
        )) : (FFT_ADDR_W + 1)'(shift_close_r + $signed(
            REL_W'(quotient_final)
        ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_divide_apart;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush || i_timing_valid) divide_r |-> !close_r;
  endproperty
  a_divide_apart :
  assert property (p_divide_apart)
  else $error("cdm_acq_read: gather closed during a division");
`endif

endmodule
