// =============================================================================
// cdm_trk_dop.sv : Doppler spread from the pilot coherences
// =============================================================================

module cdm_trk_dop
  import cdm_pkg::*;
  import cdm_trk_pkg::*;
  import cdm_trk_dop_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    input  logic                     i_clear,
    input  logic  [             3:0] i_avg_log2,
    input  logic                     i_pass_start,
    input  logic                     i_gain_step,
    input  logic  [GAIN_RATIO_W-1:0] i_gain_inverse,
    input  logic                     i_pilot_valid,
    input  logic  [     PILOT_W-1:0] i_pilot_index,
    input  cplx_t                    i_pilot_new,
    input  cplx_t                    i_pilot_old,
    input  logic                     i_commit,
    output logic                     o_valid,
    output logic  [   DOPPLER_W-1:0] o_spread
);

  // Pass sums enter the block sums with PASS_SHIFT, so that 2^8 passes of
  // 177 pilots at full scale still fit 32 bits.
  // verilog_format: off
  localparam int unsigned PILOT_DEPTH   = 256;
  localparam int unsigned SUM_W         = 32;
  localparam int unsigned PROD_SHIFT    = 8;
  localparam int unsigned PASS_SHIFT    = 8;
  localparam int unsigned BLOCK_COUNT_W = 16;
  localparam int unsigned NORM_W        = 6;
  localparam int unsigned SQUARE_W      = 2 * SAMPLE_W;
  localparam int unsigned HALF_W        = SQUARE_W / 2;
  localparam int unsigned MANT_W        = cdm_recip_pkg::RECIP_MANT_W;
  localparam int unsigned SHIFT_W       = cdm_recip_pkg::RECIP_SHIFT_W;
  localparam int unsigned PRODUCT_W     = HALF_W + MANT_W;
  localparam int unsigned WIDE_W        = SQUARE_W + MANT_W;
  localparam int unsigned RATIO_W       = 32;
  localparam int unsigned RATIO_PAIRS   = RATIO_W / 2;
  localparam int unsigned ROOT_W        = $bits(ROOT[0]);
  localparam int unsigned CORR_W        = $bits(CORR[0]);
  localparam int unsigned SCALED_W      = 32;
  localparam int unsigned ESTIMATE_W    = 16;
  localparam int unsigned CORRECTED_W   = 32;
  localparam logic signed [SUM_W:0] SUM_MAX = (SUM_W + 1)'(2 ** (SUM_W - 1) - 1);
  localparam int unsigned FACTOR_W       = 15;
  localparam int unsigned FACTOR_FRAC    = FACTOR_W - 1;
  localparam int unsigned EXP_W          = 8;
  localparam int unsigned STEP_W         = FACTOR_W + GAIN_RATIO_W;
  localparam int unsigned LEAD_W         = $clog2(STEP_W);
  localparam int unsigned LAG_PRODUCT_W  = 2 * FACTOR_W;
  localparam int unsigned PART_W         = 16;
  localparam int unsigned LOW_W          = PART_W - 1;
  localparam int unsigned CONTRIB_W      = SUM_W - PASS_SHIFT;
  localparam int unsigned HIGH_W         = CONTRIB_W - LOW_W;
  localparam int unsigned PART_PRODUCT_W = PART_W + FACTOR_W + 1;
  localparam int unsigned FULL_W         = PART_PRODUCT_W + LOW_W;
  localparam int unsigned SCALED_SUM_W   = FULL_W + SUM_W;
  localparam int unsigned LEFT_MAX       = SUM_W;
  localparam int unsigned RIGHT_MAX      = FULL_W;
  localparam logic [FACTOR_W-1:0]     FACTOR_ONE = FACTOR_W'(2 ** FACTOR_FRAC);
  localparam logic signed [EXP_W-1:0] EXP_LIMIT  = EXP_W'(2 ** (EXP_W - 2));
  // verilog_format: on

  function automatic logic signed [SUM_W-1:0] sum_clamp(input logic signed [SUM_W:0] value);
    if (value > SUM_MAX) return SUM_W'(SUM_MAX);
    if (value < -SUM_MAX) return SUM_W'(-SUM_MAX);
    return SUM_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Pilot two symbols back
  // ---------------------------------------------------------------------------
  // Every pass writes the pilots of the previous symbol, so a pass reads those
  // of the symbol before that at the same index.
  cplx_t pilot_back2;
  logic  pilot_go_r;
  logic  read_go_r;
  logic  part_go_r;
  logic  cross_go_r;
  cplx_t new_r;
  cplx_t old_r;
  cplx_t new_hold_r;
  cplx_t old_hold_r;
  cplx_t back2_r;

  cdm_ram_1r1w #(
      .DEPTH(PILOT_DEPTH),
      .WIDTH(2 * SAMPLE_W)
  ) u_back2 (
      .i_clk  (i_clk),
      .i_we   (i_pilot_valid),
      .i_waddr(i_pilot_index),
      .i_wdata(i_pilot_old),
      .i_re   (i_pilot_valid),
      .i_raddr(i_pilot_index),
      .o_rdata(pilot_back2)
  );

  // ---------------------------------------------------------------------------
  // Lag-1 and lag-2 products
  // ---------------------------------------------------------------------------
  logic signed [SQUARE_W-1:0] lag1_rr_r;
  logic signed [SQUARE_W-1:0] lag1_ii_r;
  logic signed [SQUARE_W-1:0] lag1_ir_r;
  logic signed [SQUARE_W-1:0] lag1_ri_r;
  logic signed [SQUARE_W-1:0] lag2_rr_r;
  logic signed [SQUARE_W-1:0] lag2_ii_r;
  logic signed [SQUARE_W-1:0] lag2_ir_r;
  logic signed [SQUARE_W-1:0] lag2_ri_r;
  logic signed [  SQUARE_W:0] lag1_re;
  logic signed [  SQUARE_W:0] lag1_im;
  logic signed [  SQUARE_W:0] lag2_re;
  logic signed [  SQUARE_W:0] lag2_im;
  logic signed [   SUM_W-1:0] lag1_re_r;
  logic signed [   SUM_W-1:0] lag1_im_r;
  logic signed [   SUM_W-1:0] lag2_re_r;
  logic signed [   SUM_W-1:0] lag2_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pilot_go_r <= 1'b0;
      read_go_r  <= 1'b0;
      part_go_r  <= 1'b0;
      cross_go_r <= 1'b0;
    end else begin
      pilot_go_r <= i_pilot_valid;
      read_go_r  <= pilot_go_r;
      part_go_r  <= read_go_r;
      cross_go_r <= part_go_r;
    end
    new_r      <= i_pilot_new;
    old_r      <= i_pilot_old;
    new_hold_r <= new_r;
    old_hold_r <= old_r;
    back2_r    <= pilot_back2;
    lag1_rr_r  <= new_hold_r.re * old_hold_r.re;
    lag1_ii_r  <= new_hold_r.im * old_hold_r.im;
    lag1_ir_r  <= new_hold_r.im * old_hold_r.re;
    lag1_ri_r  <= new_hold_r.re * old_hold_r.im;
    lag2_rr_r  <= new_hold_r.re * back2_r.re;
    lag2_ii_r  <= new_hold_r.im * back2_r.im;
    lag2_ir_r  <= new_hold_r.im * back2_r.re;
    lag2_ri_r  <= new_hold_r.re * back2_r.im;
    lag1_re_r  <= SUM_W'(lag1_re >>> PROD_SHIFT);
    lag1_im_r  <= SUM_W'(lag1_im >>> PROD_SHIFT);
    lag2_re_r  <= SUM_W'(lag2_re >>> PROD_SHIFT);
    lag2_im_r  <= SUM_W'(lag2_im >>> PROD_SHIFT);
  end

  assign lag1_re = (SQUARE_W + 1)'(lag1_rr_r) + (SQUARE_W + 1)'(lag1_ii_r);
  assign lag1_im = (SQUARE_W + 1)'(lag1_ir_r) - (SQUARE_W + 1)'(lag1_ri_r);
  assign lag2_re = (SQUARE_W + 1)'(lag2_rr_r) + (SQUARE_W + 1)'(lag2_ii_r);
  assign lag2_im = (SQUARE_W + 1)'(lag2_ir_r) - (SQUARE_W + 1)'(lag2_ri_r);

  // ---------------------------------------------------------------------------
  // Pass sums
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] pass1_re_r;
  logic signed [SUM_W-1:0] pass1_im_r;
  logic signed [SUM_W-1:0] pass2_re_r;
  logic signed [SUM_W-1:0] pass2_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_pass_start) begin
      pass1_re_r <= '0;
      pass1_im_r <= '0;
      pass2_re_r <= '0;
      pass2_im_r <= '0;
    end else if (cross_go_r) begin
      pass1_re_r <= pass1_re_r + lag1_re_r;
      pass1_im_r <= pass1_im_r + lag1_im_r;
      pass2_re_r <= pass2_re_r + lag2_re_r;
      pass2_im_r <= pass2_im_r + lag2_im_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain factors
  // ---------------------------------------------------------------------------
  // Factors of the current pass and the two before it, each a mantissa in
  // [1, 2) with FACTOR_FRAC fraction bits and an exponent.
  function automatic logic [LEAD_W-1:0] leading_one(input logic [STEP_W-1:0] value);
    leading_one = '0;
    for (int bit_index = 0; bit_index < STEP_W; bit_index++) begin
      if (value[bit_index]) leading_one = LEAD_W'(bit_index);
    end
  endfunction

  function automatic logic signed [EXP_W-1:0] exp_clamp(input logic signed [EXP_W+1:0] value);
    if (value > (EXP_W + 2)'(EXP_LIMIT)) return EXP_LIMIT;
    if (value < -(EXP_W + 2)'(EXP_LIMIT)) return -EXP_LIMIT;
    return EXP_W'(value);
  endfunction

  logic        [     FACTOR_W-1:0] mant0_r;
  logic        [     FACTOR_W-1:0] mant1_r;
  logic        [     FACTOR_W-1:0] mant2_r;
  logic signed [        EXP_W-1:0] exp0_r;
  logic signed [        EXP_W-1:0] exp1_r;
  logic signed [        EXP_W-1:0] exp2_r;
  logic                            rebase_r;
  logic                            step_go_r;
  logic        [ GAIN_RATIO_W-1:0] inverse_r;
  logic                            step_product_go_r;
  logic        [       STEP_W-1:0] step_product_r;
  logic                            step_lead_go_r;
  logic        [       STEP_W-1:0] step_held_r;
  logic        [       LEAD_W-1:0] step_lead_r;
  logic                            lag_go_r;
  logic        [LAG_PRODUCT_W-1:0] lag1_factor_product_r;
  logic        [LAG_PRODUCT_W-1:0] lag2_factor_product_r;
  logic signed [          EXP_W:0] lag1_exp_sum_r;
  logic signed [          EXP_W:0] lag2_exp_sum_r;
  logic        [     FACTOR_W-1:0] lag1_mant_r;
  logic        [     FACTOR_W-1:0] lag2_mant_r;
  logic signed [        EXP_W+1:0] lag1_exp_r;
  logic signed [        EXP_W+1:0] lag2_exp_r;
  logic signed [        EXP_W+1:0] step_exp;
  logic                            block_done;

  // A step product lies in [2^14, 2^31), so the leading one is at bit 14 or
  // above and the new exponent is the old one plus its position less 28.
  assign step_exp = (EXP_W + 2)'(exp0_r) + (EXP_W + 2)'(step_lead_r)
      - (EXP_W + 2)'(FACTOR_FRAC + GAIN_RATIO_FRAC_W);

  // Shift the history at every pass start. After a block end or a clear the
  // newest exponent is taken from all three, which rescales the whole history
  // by a power of two and leaves the coherence ratio as it is.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mant0_r           <= FACTOR_ONE;
      mant1_r           <= FACTOR_ONE;
      mant2_r           <= FACTOR_ONE;
      exp0_r            <= '0;
      exp1_r            <= '0;
      exp2_r            <= '0;
      rebase_r          <= 1'b0;
      step_go_r         <= 1'b0;
      inverse_r         <= '0;
      step_product_go_r <= 1'b0;
      step_product_r    <= '0;
      step_lead_go_r    <= 1'b0;
      step_held_r       <= '0;
      step_lead_r       <= '0;
      lag_go_r          <= 1'b0;
    end else begin
      step_go_r         <= i_pass_start && i_gain_step && (i_gain_inverse != '0);
      step_product_go_r <= step_go_r;
      step_lead_go_r    <= step_product_go_r;
      lag_go_r          <= i_pass_start || step_lead_go_r;
      if (i_pass_start) begin
        inverse_r <= i_gain_inverse;
        mant2_r   <= mant1_r;
        mant1_r   <= mant0_r;
        rebase_r  <= 1'b0;
        if (rebase_r) begin
          exp2_r <= exp_clamp((EXP_W + 2)'(exp1_r) - (EXP_W + 2)'(exp0_r));
          exp1_r <= '0;
          exp0_r <= '0;
        end else begin
          exp2_r <= exp1_r;
          exp1_r <= exp0_r;
        end
      end
      if (block_done || i_clear) begin
        rebase_r <= 1'b1;
      end
      if (step_go_r) begin
        step_product_r <= STEP_W'(mant0_r) * STEP_W'(inverse_r);
      end
      if (step_product_go_r) begin
        step_held_r <= step_product_r;
        step_lead_r <= leading_one(step_product_r);
      end
      if (step_lead_go_r) begin
        mant0_r <= FACTOR_W'(step_held_r >> (step_lead_r - LEAD_W'(FACTOR_FRAC)));
        exp0_r  <= exp_clamp(step_exp);
      end
    end
  end

  // The product of two mantissas lies in [1, 4), so one bit renormalizes it.
  logic lag_norm_go_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lag_norm_go_r         <= 1'b0;
      lag1_factor_product_r <= '0;
      lag2_factor_product_r <= '0;
      lag1_exp_sum_r        <= '0;
      lag2_exp_sum_r        <= '0;
      lag1_mant_r           <= FACTOR_ONE;
      lag2_mant_r           <= FACTOR_ONE;
      lag1_exp_r            <= '0;
      lag2_exp_r            <= '0;
    end else begin
      lag_norm_go_r <= lag_go_r;
      if (lag_go_r) begin
        lag1_factor_product_r <= LAG_PRODUCT_W'(mant0_r) * LAG_PRODUCT_W'(mant1_r);
        lag2_factor_product_r <= LAG_PRODUCT_W'(mant0_r) * LAG_PRODUCT_W'(mant2_r);
        lag1_exp_sum_r        <= (EXP_W + 1)'(exp0_r) + (EXP_W + 1)'(exp1_r);
        lag2_exp_sum_r        <= (EXP_W + 1)'(exp0_r) + (EXP_W + 1)'(exp2_r);
      end
      if (lag_norm_go_r) begin
        if (lag1_factor_product_r[LAG_PRODUCT_W-1]) begin
          lag1_mant_r <= lag1_factor_product_r[LAG_PRODUCT_W-1-:FACTOR_W];
          lag1_exp_r  <= (EXP_W + 2)'(lag1_exp_sum_r) + (EXP_W + 2)'(1);
        end else begin
          lag1_mant_r <= lag1_factor_product_r[LAG_PRODUCT_W-2-:FACTOR_W];
          lag1_exp_r  <= (EXP_W + 2)'(lag1_exp_sum_r);
        end
        if (lag2_factor_product_r[LAG_PRODUCT_W-1]) begin
          lag2_mant_r <= lag2_factor_product_r[LAG_PRODUCT_W-1-:FACTOR_W];
          lag2_exp_r  <= (EXP_W + 2)'(lag2_exp_sum_r) + (EXP_W + 2)'(1);
        end else begin
          lag2_mant_r <= lag2_factor_product_r[LAG_PRODUCT_W-2-:FACTOR_W];
          lag2_exp_r  <= (EXP_W + 2)'(lag2_exp_sum_r);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scaled pass sums
  // ---------------------------------------------------------------------------
  // A taken pass latches its shifted sums and factors. Each sum splits into
  // a signed high part and a 15-bit low part, so that both products stay
  // within one 16x16 multiply.
  typedef logic signed [CONTRIB_W-1:0] contrib_t;
  typedef logic signed [FULL_W-1:0] full_t;

  // Saturation is read from the bits above the result, which all equal the
  // sign when it fits, so that no wide compare sits in the stage.
  function automatic logic signed [SUM_W-1:0] scale_clamp(
      input logic signed [SCALED_SUM_W-1:0] value);
    logic [SCALED_SUM_W-SUM_W:0] top;
    top = value[SCALED_SUM_W-1:SUM_W-1];
    if (!(&top) && (|top)) return value[SCALED_SUM_W-1] ? -SUM_W'(SUM_MAX) : SUM_W'(SUM_MAX);
    if (&top && (value[SUM_W-2:0] == '0)) return -SUM_W'(SUM_MAX);
    return value[SUM_W-1:0];
  endfunction

  // Shift by exponent - FACTOR_FRAC, limited to where the result saturates
  // or is all sign.
  function automatic logic signed [SCALED_SUM_W-1:0] scale_shift(
      input full_t value, input logic signed [EXP_W+1:0] exponent);
    logic signed [EXP_W+1:0] amount;
    amount = exponent - (EXP_W + 2)'(FACTOR_FRAC);
    if (amount >= 0) begin
      if (amount > (EXP_W + 2)'(LEFT_MAX)) amount = (EXP_W + 2)'(LEFT_MAX);
      return SCALED_SUM_W'(value) <<< amount;
    end
    if (-amount > (EXP_W + 2)'(RIGHT_MAX)) amount = -(EXP_W + 2)'(RIGHT_MAX);
    return SCALED_SUM_W'(value) >>> (-amount);
  endfunction

  // The four parts of a pass go through one lane on consecutive clocks,
  // lag-1 real and imaginary first, because a pass comes once a symbol.
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2;
  localparam logic [LANE_W-1:0] LANE_LAST = LANE_W'(LANES - 1);

  logic                             accept_go_r;
  contrib_t                         contrib_r       [LANES];
  logic        [      FACTOR_W-1:0] accept1_mant_r;
  logic        [      FACTOR_W-1:0] accept2_mant_r;
  logic signed [         EXP_W+1:0] accept1_exp_r;
  logic signed [         EXP_W+1:0] accept2_exp_r;
  logic                             issue_go_r;
  logic        [        LANE_W-1:0] issue_lane_r;
  logic                             join_go_r;
  logic        [        LANE_W-1:0] join_lane_r;
  logic signed [PART_PRODUCT_W-1:0] high_product_r;
  logic signed [PART_PRODUCT_W-1:0] low_product_r;
  logic                             shift_go_r;
  logic        [        LANE_W-1:0] shift_lane_r;
  full_t                            full_r;
  logic                             weight_go_r;
  logic        [        LANE_W-1:0] weight_lane_r;
  logic signed [  SCALED_SUM_W-1:0] shifted_r;
  logic                             weighted_go_r;
  logic        [        LANE_W-1:0] weighted_lane_r;
  logic signed [         SUM_W-1:0] weighted_r      [LANES];
  logic signed [         SUM_W-1:0] pass_sum        [LANES];
  contrib_t                         issue_contrib;
  logic signed [        HIGH_W-1:0] high_part;
  logic signed [        PART_W-1:0] low_part;
  logic signed [        PART_W-1:0] mant_part;
  logic signed [PART_PRODUCT_W-1:0] joined;
  logic signed [         EXP_W+1:0] shift_exp;

  assign pass_sum[0]   = pass1_re_r;
  assign pass_sum[1]   = pass1_im_r;
  assign pass_sum[2]   = pass2_re_r;
  assign pass_sum[3]   = pass2_im_r;
  assign issue_contrib = contrib_r[issue_lane_r];
  assign high_part     = issue_contrib[CONTRIB_W-1:LOW_W];
  assign low_part      = {1'b0, issue_contrib[LOW_W-1:0]};
  assign mant_part     = {1'b0, issue_lane_r[1] ? accept2_mant_r : accept1_mant_r};
  assign joined        = high_product_r + (low_product_r >>> LOW_W);
  assign shift_exp     = shift_lane_r[1] ? accept2_exp_r : accept1_exp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_clear) begin
      issue_go_r      <= 1'b0;
      issue_lane_r    <= '0;
      join_go_r       <= 1'b0;
      join_lane_r     <= '0;
      shift_go_r      <= 1'b0;
      shift_lane_r    <= '0;
      weight_go_r     <= 1'b0;
      weight_lane_r   <= '0;
      weighted_go_r   <= 1'b0;
      weighted_lane_r <= '0;
    end else begin
      if (accept_go_r) begin
        issue_go_r   <= 1'b1;
        issue_lane_r <= '0;
      end else if (issue_go_r) begin
        issue_go_r   <= issue_lane_r != LANE_LAST;
        issue_lane_r <= issue_lane_r + LANE_W'(1);
      end
      join_go_r       <= issue_go_r;
      join_lane_r     <= issue_lane_r;
      shift_go_r      <= join_go_r;
      shift_lane_r    <= join_lane_r;
      weight_go_r     <= shift_go_r;
      weight_lane_r   <= shift_lane_r;
      weighted_go_r   <= weight_go_r;
      weighted_lane_r <= weight_lane_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_go_r) begin
      accept1_mant_r <= lag1_mant_r;
      accept2_mant_r <= lag2_mant_r;
      accept1_exp_r  <= lag1_exp_r;
      accept2_exp_r  <= lag2_exp_r;
      for (int lane = 0; lane < LANES; lane++) begin
        contrib_r[lane] <= CONTRIB_W'(pass_sum[lane] >>> PASS_SHIFT);
      end
    end
    if (issue_go_r) begin
      high_product_r <= high_part * mant_part;
      low_product_r  <= low_part * mant_part;
    end
    if (join_go_r) begin
      full_r <= {joined, low_product_r[LOW_W-1:0]};
    end
    if (shift_go_r) begin
      shifted_r <= scale_shift(full_r, shift_exp);
    end
    if (weight_go_r) begin
      weighted_r[weight_lane_r] <= scale_clamp(shifted_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Block sums
  // ---------------------------------------------------------------------------
  // A pass enters the block only when the loops took it and the one before
  // it, so that the lag-2 pilots come from two clean steps.
  logic                            taken_r;
  logic                            prev_taken_r;
  logic                            sum_go_r;
  logic                            clamp_go_r;
  logic signed [          SUM_W:0] block1_re_sum_r;
  logic signed [          SUM_W:0] block1_im_sum_r;
  logic signed [          SUM_W:0] block2_re_sum_r;
  logic signed [          SUM_W:0] block2_im_sum_r;
  logic signed [        SUM_W-1:0] block1_re_r;
  logic signed [        SUM_W-1:0] block1_im_r;
  logic signed [        SUM_W-1:0] block2_re_r;
  logic signed [        SUM_W-1:0] block2_im_r;
  logic        [BLOCK_COUNT_W-1:0] count_r;
  logic        [  BLOCK_COUNT_W:0] count_next;
  logic                            compute_go_r;
  logic signed [        SUM_W-1:0] held1_re_r;
  logic signed [        SUM_W-1:0] held1_im_r;
  logic signed [        SUM_W-1:0] held2_re_r;
  logic signed [        SUM_W-1:0] held2_im_r;

  assign count_next = (BLOCK_COUNT_W + 1)'(count_r) + 1'b1;
  assign block_done = clamp_go_r && (count_next >= ((BLOCK_COUNT_W + 1)'(1) << i_avg_log2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_clear) begin
      taken_r         <= 1'b0;
      prev_taken_r    <= 1'b0;
      accept_go_r     <= 1'b0;
      sum_go_r        <= 1'b0;
      clamp_go_r      <= 1'b0;
      block1_re_sum_r <= '0;
      block1_im_sum_r <= '0;
      block2_re_sum_r <= '0;
      block2_im_sum_r <= '0;
      block1_re_r     <= '0;
      block1_im_r     <= '0;
      block2_re_r     <= '0;
      block2_im_r     <= '0;
      count_r         <= '0;
      compute_go_r    <= 1'b0;
      held1_re_r      <= '0;
      held1_im_r      <= '0;
      held2_re_r      <= '0;
      held2_im_r      <= '0;
    end else begin
      if (i_pass_start) begin
        prev_taken_r <= taken_r;
        taken_r      <= 1'b0;
      end else if (i_commit) begin
        taken_r <= 1'b1;
      end
      accept_go_r  <= i_commit && prev_taken_r && !i_pass_start;
      sum_go_r     <= weighted_go_r && (weighted_lane_r == LANE_LAST);
      clamp_go_r   <= sum_go_r;
      compute_go_r <= block_done;
      if (sum_go_r) begin
        block1_re_sum_r <= (SUM_W + 1)'(block1_re_r) + (SUM_W + 1)'(weighted_r[0]);
        block1_im_sum_r <= (SUM_W + 1)'(block1_im_r) + (SUM_W + 1)'(weighted_r[1]);
        block2_re_sum_r <= (SUM_W + 1)'(block2_re_r) + (SUM_W + 1)'(weighted_r[2]);
        block2_im_sum_r <= (SUM_W + 1)'(block2_im_r) + (SUM_W + 1)'(weighted_r[3]);
      end
      if (block_done) begin
        held1_re_r  <= sum_clamp(block1_re_sum_r);
        held1_im_r  <= sum_clamp(block1_im_sum_r);
        held2_re_r  <= sum_clamp(block2_re_sum_r);
        held2_im_r  <= sum_clamp(block2_im_sum_r);
        block1_re_r <= '0;
        block1_im_r <= '0;
        block2_re_r <= '0;
        block2_im_r <= '0;
        count_r     <= '0;
      end else if (clamp_go_r) begin
        block1_re_r <= sum_clamp(block1_re_sum_r);
        block1_im_r <= sum_clamp(block1_im_sum_r);
        block2_re_r <= sum_clamp(block2_re_sum_r);
        block2_im_r <= sum_clamp(block2_im_sum_r);
        count_r     <= BLOCK_COUNT_W'(count_next);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coherence ratio
  // ---------------------------------------------------------------------------
  // Both lags take the shift that brings the larger part of the lag-1 sum to
  // 2^14 up to 2^15 - 1, so |C1|^2 lies in 2^28 to 2^31 and the lag-2 parts
  // saturate only when lag 2 is the stronger, where q is 0 anyway.
  function automatic logic signed [NORM_W-1:0] norm_shift(input logic signed [SUM_W-1:0] re,
                                                          input logic signed [SUM_W-1:0] im);
    logic [SUM_W-1:0] bits;
    bits = (re[SUM_W-1] ? ~re : re) | (im[SUM_W-1] ? ~im : im);
    norm_shift = NORM_W'(-(SAMPLE_W - 2));
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (bits[bit_index]) norm_shift = NORM_W'(bit_index - (SAMPLE_W - 2));
    end
  endfunction

  localparam int unsigned NORM_WIDE_W = SUM_W + SAMPLE_W;
  localparam logic signed [NORM_WIDE_W-1:0] UNIT_MAX = NORM_WIDE_W'(2 ** (SAMPLE_W - 1) - 1);

  function automatic logic signed [SAMPLE_W-1:0] normalized(input logic signed [SUM_W-1:0] value,
                                                            input logic signed [NORM_W-1:0] shift);
    logic signed [NORM_WIDE_W-1:0] wide;
    if (shift < 0) wide = NORM_WIDE_W'(value) <<< (-shift);
    else wide = NORM_WIDE_W'(value) >>> shift;
    if (wide > UNIT_MAX) return SAMPLE_W'(UNIT_MAX);
    if (wide < -UNIT_MAX) return SAMPLE_W'(-UNIT_MAX);
    return SAMPLE_W'(wide);
  endfunction

  logic signed [  NORM_W-1:0] shift_r;
  logic                       norm_go_r;
  logic                       zero_r;
  cplx_t                      unit1_r;
  cplx_t                      unit2_r;
  logic                       square_go_r;
  logic signed [SQUARE_W-1:0] square1_re_r;
  logic signed [SQUARE_W-1:0] square1_im_r;
  logic signed [SQUARE_W-1:0] square2_re_r;
  logic signed [SQUARE_W-1:0] square2_im_r;
  logic                       power_go_r;
  logic        [SQUARE_W-1:0] power1_r;
  logic        [SQUARE_W-1:0] power2_r;
  logic                       loss_go_r;
  logic        [SQUARE_W-1:0] loss_r;
  logic                       recip_valid;
  logic        [  MANT_W-1:0] recip_mant;
  logic        [ SHIFT_W-1:0] recip_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_clear) begin
      shift_r      <= '0;
      norm_go_r    <= 1'b0;
      zero_r       <= 1'b0;
      unit1_r      <= '0;
      unit2_r      <= '0;
      square_go_r  <= 1'b0;
      square1_re_r <= '0;
      square1_im_r <= '0;
      square2_re_r <= '0;
      square2_im_r <= '0;
      power_go_r   <= 1'b0;
      power1_r     <= '0;
      power2_r     <= '0;
      loss_go_r    <= 1'b0;
      loss_r       <= '0;
    end else begin
      norm_go_r   <= compute_go_r;
      square_go_r <= norm_go_r;
      power_go_r  <= square_go_r;
      loss_go_r   <= power_go_r;
      if (compute_go_r) begin
        shift_r <= norm_shift(held1_re_r, held1_im_r);
        zero_r  <= (held1_re_r == '0) && (held1_im_r == '0);
      end
      if (norm_go_r) begin
        unit1_r.re <= normalized(held1_re_r, shift_r);
        unit1_r.im <= normalized(held1_im_r, shift_r);
        unit2_r.re <= normalized(held2_re_r, shift_r);
        unit2_r.im <= normalized(held2_im_r, shift_r);
      end
      if (square_go_r) begin
        square1_re_r <= unit1_r.re * unit1_r.re;
        square1_im_r <= unit1_r.im * unit1_r.im;
        square2_re_r <= unit2_r.re * unit2_r.re;
        square2_im_r <= unit2_r.im * unit2_r.im;
      end
      if (power_go_r) begin
        power1_r <= SQUARE_W'(square1_re_r) + SQUARE_W'(square1_im_r);
        power2_r <= SQUARE_W'(square2_re_r) + SQUARE_W'(square2_im_r);
      end
      if (loss_go_r) begin
        loss_r <= (power1_r > power2_r && !zero_r) ? power1_r - power2_r : '0;
      end
    end
  end

  // loss_r holds for the reciprocal latency, because a block spans at least
  // one symbol.
  cdm_recip #(
      .USER_W(1)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(loss_go_r),
      .i_value(power1_r),
      .i_user (1'b0),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      // verilator lint_off PINCONNECTEMPTY
      .o_user ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Square root and coherence correction
  // ---------------------------------------------------------------------------
  // q = loss/|C1|^2 in 2^-32, from the 16-bit halves of the loss times the
  // reciprocal. |C1|^2 >= 2^28 keeps the shift e - 32 between 11 and 15.
  localparam int unsigned ROOT_INDEX_W = ROOT_BITS;
  localparam int unsigned PAIRS_W = 5;
  localparam int unsigned CORR_INDEX_W = $clog2(CORR_ENTRIES);

  logic                    product_go_r;
  logic [   PRODUCT_W-1:0] product_high_r;
  logic [   PRODUCT_W-1:0] product_low_r;
  logic [     SHIFT_W-1:0] product_shift_r;
  logic                    quotient_go_r;
  logic [      WIDE_W-1:0] quotient_wide_r;
  logic [     SHIFT_W-1:0] quotient_shift_r;
  logic                    ratio_go_r;
  logic [     RATIO_W-1:0] ratio_r;
  logic                    root_go_r;
  logic [     PAIRS_W-1:0] pairs_r;
  logic [ROOT_INDEX_W-1:0] root_index_r;
  logic                    root_zero_r;
  logic                    scale_go_r;
  logic [      ROOT_W-1:0] root_r;
  logic [     PAIRS_W-1:0] root_pairs_r;
  logic                    estimate_go_r;
  logic [    SCALED_W-1:0] scaled_r;
  logic [     PAIRS_W-1:0] scaled_pairs_r;
  logic                    corr_go_r;
  logic [  ESTIMATE_W-1:0] estimate_r;
  logic                    multiply_go_r;
  logic [      CORR_W-1:0] corr_word_r;
  logic                    spread_go_r;
  logic [ CORRECTED_W-1:0] corrected_r;
  logic [   DOPPLER_W-1:0] corrected;
  logic [     PAIRS_W-1:0] pairs;
  logic [ROOT_INDEX_W-1:0] ratio_top;
  logic [  ESTIMATE_W-1:0] estimate;
  logic [CORR_INDEX_W-1:0] corr_index;
  logic [   PRODUCT_W-1:0] quotient_high;
  logic [     SHIFT_W-1:0] estimate_shift;
  logic [      WIDE_W-1:0] ratio_wide;

  // Leading pairs of zero bits, so that the normalized ratio keeps an even
  // shift and its square root a whole one.
  always_comb begin
    pairs = PAIRS_W'(RATIO_PAIRS);
    for (int pair = 0; pair < RATIO_PAIRS; pair++) begin
      if (ratio_r[2*pair+:2] != 2'b00) pairs = PAIRS_W'(RATIO_PAIRS - 1 - pair);
    end
  end

  assign ratio_top = ROOT_INDEX_W'((ratio_r << (2 * pairs)) >> (RATIO_W - ROOT_INDEX_W));
  assign quotient_high = product_high_r + PRODUCT_W'(product_low_r[PRODUCT_W-1:HALF_W]);
  assign ratio_wide = quotient_wide_r >> (quotient_shift_r - SHIFT_W'(RATIO_W));
  assign estimate_shift = SHIFT_W'(ROOT_W) + SHIFT_W'(scaled_pairs_r);
  assign estimate = (scaled_r >> estimate_shift) > SCALED_W'(2 ** ESTIMATE_W - 1) ?
      '1 : ESTIMATE_W'(scaled_r >> estimate_shift);
  assign corr_index = ((estimate_r >> CORR_SHIFT) > ESTIMATE_W'(CORR_ENTRIES - 1)) ?
      '1 : CORR_INDEX_W'(estimate_r >> CORR_SHIFT);
  assign corrected = ((corrected_r >> CORR_FRAC) > CORRECTED_W'(2 ** DOPPLER_W - 1)) ?
      '1 : DOPPLER_W'(corrected_r >> CORR_FRAC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_clear) begin
      product_go_r     <= 1'b0;
      product_high_r   <= '0;
      product_low_r    <= '0;
      product_shift_r  <= '0;
      quotient_go_r    <= 1'b0;
      quotient_wide_r  <= '0;
      quotient_shift_r <= '0;
      ratio_go_r       <= 1'b0;
      ratio_r          <= '0;
      root_go_r        <= 1'b0;
      pairs_r          <= '0;
      root_index_r     <= '0;
      root_zero_r      <= 1'b0;
      scale_go_r       <= 1'b0;
      root_r           <= '0;
      root_pairs_r     <= '0;
      estimate_go_r    <= 1'b0;
      scaled_r         <= '0;
      scaled_pairs_r   <= '0;
      corr_go_r        <= 1'b0;
      estimate_r       <= '0;
      multiply_go_r    <= 1'b0;
      corr_word_r      <= '0;
      spread_go_r      <= 1'b0;
      corrected_r      <= '0;
      o_valid          <= 1'b0;
      o_spread         <= '0;
    end else begin
      product_go_r  <= recip_valid;
      quotient_go_r <= product_go_r;
      ratio_go_r    <= quotient_go_r;
      root_go_r     <= ratio_go_r;
      scale_go_r    <= root_go_r;
      estimate_go_r <= scale_go_r;
      corr_go_r     <= estimate_go_r;
      multiply_go_r <= corr_go_r;
      spread_go_r   <= multiply_go_r;
      if (recip_valid) begin
        product_high_r  <= PRODUCT_W'(loss_r[SQUARE_W-1:HALF_W]) * PRODUCT_W'(recip_mant);
        product_low_r   <= PRODUCT_W'(loss_r[HALF_W-1:0]) * PRODUCT_W'(recip_mant);
        product_shift_r <= recip_shift;
      end
      if (product_go_r) begin
        quotient_wide_r  <= {quotient_high, product_low_r[HALF_W-1:0]};
        quotient_shift_r <= product_shift_r;
      end
      if (quotient_go_r) begin
        ratio_r <= (quotient_shift_r < SHIFT_W'(RATIO_W)) ? '1 :
            (ratio_wide > WIDE_W'({RATIO_W{1'b1}})) ? '1 : RATIO_W'(ratio_wide);
      end
      if (ratio_go_r) begin
        pairs_r      <= pairs;
        root_index_r <= ratio_top;
        root_zero_r  <= ratio_r == '0;
      end
      if (root_go_r) begin
        root_r       <= root_zero_r ? '0 : ROOT[root_index_r];
        root_pairs_r <= pairs_r;
      end
      if (scale_go_r) begin
        scaled_r       <= SCALED_W'(root_r) * SCALED_W'(SPREAD_SCALE);
        scaled_pairs_r <= root_pairs_r;
      end
      if (estimate_go_r) begin
        estimate_r <= estimate;
      end
      // estimate_r holds until the next block, so the multiply takes it unstaged
      if (corr_go_r) begin
        corr_word_r <= CORR[corr_index];
      end
      if (multiply_go_r) begin
        corrected_r <= CORRECTED_W'(estimate_r) * CORRECTED_W'(corr_word_r);
      end
      if (spread_go_r) begin
        o_valid  <= 1'b1;
        o_spread <= corrected;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_root_index_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
      root_go_r && !root_zero_r |-> root_index_r >= ROOT_INDEX_W'(ROOT_FIRST);
  endproperty
  a_root_index_range :
  assert property (p_root_index_range)
  else $error("cdm_trk_dop: root table index below the normalized range");

  property p_block_apart;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
      compute_go_r |=> !compute_go_r [* 40];
  endproperty
  a_block_apart :
  assert property (p_block_apart)
  else $error("cdm_trk_dop: blocks closer than the ratio pipeline");

  property p_factors_settled;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pass_start |=> !i_commit [* 8];
  endproperty
  a_factors_settled :
  assert property (p_factors_settled)
  else $error("cdm_trk_dop: commit before the gain factors of its pass settled");

  property p_scale_idle;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
      i_commit |-> !(accept_go_r || issue_go_r || join_go_r || shift_go_r || weight_go_r
                     || weighted_go_r || sum_go_r);
  endproperty
  a_scale_idle :
  assert property (p_scale_idle)
  else $error("cdm_trk_dop: commit while the previous pass is being scaled");
`endif

endmodule
