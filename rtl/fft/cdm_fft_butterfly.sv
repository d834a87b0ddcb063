// =============================================================================
// cdm_fft_butterfly.sv : twiddle multiply, radix-4/2 butterfly, block shift
// =============================================================================

module cdm_fft_butterfly
  import cdm_pkg::*;
  import cdm_fft_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_radix2,
    input  logic  [SHIFT_W-1:0] i_shift,
    input  logic                i_valid,
    input  cplx_t               i_slot   [BANKS],
    input  logic                i_bypass [BANKS],
    input  tw_t                 i_twiddle[    2],
    output logic                o_valid,
    output cplx_t               o_data   [BANKS]
);

  localparam int unsigned DEPTH = 9;

  // One fraction bit beyond GUARD_FRAC_W is carried to the block shift
  localparam int unsigned FRAC_W = GUARD_FRAC_W + 1;
  localparam int unsigned ROTATED_W = ROT_W + 1;
  localparam int unsigned LEVEL1_W = SUM1_W + 1;
  localparam int unsigned LEVEL2_W = SUM2_W + 1;
  localparam int unsigned PROD_SHIFT = TW_FRAC_W - FRAC_W;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  // A group enters every second clock at most. The multiply and combine
  // stages take its two halves on consecutive clocks, and the valid bits tell
  // which half is in flight.
  logic [DEPTH-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Input words
  // ---------------------------------------------------------------------------
  // The words of half 0 go straight to the multiplier registers and half 1
  // waits one clock, so no half select sits in front of the multiply.
  cplx_t word_r        [2];
  logic  word_bypass_r [2];
  cplx_t upper_r       [2];
  logic  upper_bypass_r[2];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (i_valid) begin
        word_r[lane]         <= i_slot[lane];
        word_bypass_r[lane]  <= i_bypass[lane];
        upper_r[lane]        <= i_slot[2+lane];
        upper_bypass_r[lane] <= i_bypass[2+lane];
      end else begin
        word_r[lane]        <= upper_r[lane];
        word_bypass_r[lane] <= upper_bypass_r[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddle multiply, two words per clock
  // ---------------------------------------------------------------------------
  // Each product keeps FRAC_W fraction bits, cut towards minus infinity.
  // The cuts lose half an LSB each on average, which the carry of the sum
  // below returns, so the rotation needs no rounding constant.
  logic signed [ROTATED_W-1:0] re_cos_r[2];
  logic signed [ROTATED_W-1:0] im_sin_r[2];
  logic signed [ROTATED_W-1:0] im_cos_r[2];
  logic signed [ROTATED_W-1:0] re_sin_r[2];

  for (genvar lane = 0; lane < 2; lane++) begin : g_multiply
    cplx_t                    word;
    logic                     bypass;
    logic signed [PROD_W-1:0] re_cos;
    logic signed [PROD_W-1:0] im_sin;
    logic signed [PROD_W-1:0] im_cos;
    logic signed [PROD_W-1:0] re_sin;

    assign word   = word_r[lane];
    assign bypass = word_bypass_r[lane];
    assign re_cos = word.re * i_twiddle[lane].cos;
    assign im_sin = word.im * i_twiddle[lane].sin;
    assign im_cos = word.im * i_twiddle[lane].cos;
    assign re_sin = word.re * i_twiddle[lane].sin;

    // Exponent 0 bypasses the table value 32767 to keep the word exact. The
    // -1 cancels the carry of the real sum.
    always_ff @(posedge i_clk) begin
      re_cos_r[lane] <= bypass ? (ROTATED_W'(word.re) <<< FRAC_W) : ROTATED_W'(re_cos >>> PROD_SHIFT);
      im_sin_r[lane] <= bypass ? '1 : ROTATED_W'(im_sin >>> PROD_SHIFT);
      im_cos_r[lane] <= bypass ? (ROTATED_W'(word.im) <<< FRAC_W) : ROTATED_W'(im_cos >>> PROD_SHIFT);
      re_sin_r[lane] <= bypass ? '0 : ROTATED_W'(re_sin >>> PROD_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Combine
  // ---------------------------------------------------------------------------
  // x * (cos - j sin) = (re*cos + im*sin) + j (im*cos - re*sin). The real sum
  // takes a carry in of one, and the subtraction has its own.
  logic signed [ROTATED_W-1:0] rotated_re_r[BANKS];
  logic signed [ROTATED_W-1:0] rotated_im_r[BANKS];

  for (genvar lane = 0; lane < 2; lane++) begin : g_combine
    logic signed [ROTATED_W-1:0] rotated_re;
    logic signed [ROTATED_W-1:0] rotated_im;

    assign rotated_re = re_cos_r[lane] + im_sin_r[lane] + ROTATED_W'(1);
    assign rotated_im = im_cos_r[lane] - re_sin_r[lane];

    always_ff @(posedge i_clk) begin
      if (valid_r[1]) begin
        rotated_re_r[lane] <= rotated_re;
        rotated_im_r[lane] <= rotated_im;
      end
      if (valid_r[2]) begin
        rotated_re_r[2+lane] <= rotated_re;
        rotated_im_r[2+lane] <= rotated_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First adder level
  // ---------------------------------------------------------------------------
  // Index 0 to 3 hold a = x0 + x2, b = x0 - x2, c = x1 + x3 and d = x1 - x3
  logic signed [LEVEL1_W-1:0] level1_re_r[BANKS];
  logic signed [LEVEL1_W-1:0] level1_im_r[BANKS];

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      level1_re_r[2*pair]   <= LEVEL1_W'(rotated_re_r[pair]) + LEVEL1_W'(rotated_re_r[2+pair]);
      level1_im_r[2*pair]   <= LEVEL1_W'(rotated_im_r[pair]) + LEVEL1_W'(rotated_im_r[2+pair]);
      level1_re_r[2*pair+1] <= LEVEL1_W'(rotated_re_r[pair]) - LEVEL1_W'(rotated_re_r[2+pair]);
      level1_im_r[2*pair+1] <= LEVEL1_W'(rotated_im_r[pair]) - LEVEL1_W'(rotated_im_r[2+pair]);
    end
  end

  // ---------------------------------------------------------------------------
  // Second adder level
  // ---------------------------------------------------------------------------
  // Radix-2 groups hold two pairs, (slot 0, slot 2) and (slot 1, slot 3), and
  // leave the first level untouched.
  logic signed [LEVEL2_W-1:0] a_re;
  logic signed [LEVEL2_W-1:0] a_im;
  logic signed [LEVEL2_W-1:0] b_re;
  logic signed [LEVEL2_W-1:0] b_im;
  logic signed [LEVEL2_W-1:0] c_re;
  logic signed [LEVEL2_W-1:0] c_im;
  logic signed [LEVEL2_W-1:0] d_re;
  logic signed [LEVEL2_W-1:0] d_im;
  logic signed [LEVEL2_W-1:0] sum_re_nxt[BANKS];
  logic signed [LEVEL2_W-1:0] sum_im_nxt[BANKS];
  logic signed [LEVEL2_W-1:0] sum_re_r  [BANKS];
  logic signed [LEVEL2_W-1:0] sum_im_r  [BANKS];

  assign a_re = LEVEL2_W'(level1_re_r[0]);
  assign a_im = LEVEL2_W'(level1_im_r[0]);
  assign b_re = LEVEL2_W'(level1_re_r[1]);
  assign b_im = LEVEL2_W'(level1_im_r[1]);
  assign c_re = LEVEL2_W'(level1_re_r[2]);
  assign c_im = LEVEL2_W'(level1_im_r[2]);
  assign d_re = LEVEL2_W'(level1_re_r[3]);
  assign d_im = LEVEL2_W'(level1_im_r[3]);

  always_comb begin
    if (i_radix2) begin
      sum_re_nxt = '{a_re, c_re, b_re, d_re};
      sum_im_nxt = '{a_im, c_im, b_im, d_im};
    end else begin
      sum_re_nxt[0] = a_re + c_re;
      sum_im_nxt[0] = a_im + c_im;
      sum_re_nxt[1] = b_re + d_im;
      sum_im_nxt[1] = b_im - d_re;
      sum_re_nxt[2] = a_re - c_re;
      sum_im_nxt[2] = a_im - c_im;
      sum_re_nxt[3] = b_re - d_im;
      sum_im_nxt[3] = b_im + d_re;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_re_r <= sum_re_nxt;
    sum_im_r <= sum_im_nxt;
  end

  // ---------------------------------------------------------------------------
  // Block shift: rounding add, shift and saturation in three stages
  // ---------------------------------------------------------------------------
  localparam int unsigned ROUNDED_W = LEVEL2_W + 1;

  logic signed [ROUNDED_W-1:0] rounded_re_r[BANKS];
  logic signed [ROUNDED_W-1:0] rounded_im_r[BANKS];
  logic signed [ROUNDED_W-1:0] shifted_re_r[BANKS];
  logic signed [ROUNDED_W-1:0] shifted_im_r[BANKS];
  cplx_t                       data_r      [BANKS];
  logic                        saturated   [BANKS];
  logic signed [ROUNDED_W-1:0] round_bit;
  int unsigned                 amount;

  assign amount    = FRAC_W + 32'(i_shift);
  assign round_bit = ROUNDED_W'(1) <<< (amount - 1);

  function automatic logic out_of_range(input logic signed [ROUNDED_W-1:0] value);
    return (value > ROUNDED_W'(SAT_MAX)) || (value < -ROUNDED_W'(SAT_MAX));
  endfunction

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < BANKS; slot++) begin
      rounded_re_r[slot] <= ROUNDED_W'(sum_re_r[slot]) + round_bit;
      rounded_im_r[slot] <= ROUNDED_W'(sum_im_r[slot]) + round_bit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < BANKS; slot++) begin
      shifted_re_r[slot] <= rounded_re_r[slot] >>> amount;
      shifted_im_r[slot] <= rounded_im_r[slot] >>> amount;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < BANKS; slot++) begin
      data_r[slot].re <= saturate(WIDE_W'(shifted_re_r[slot]));
      data_r[slot].im <= saturate(WIDE_W'(shifted_im_r[slot]));
    end
  end

  for (genvar slot = 0; slot < BANKS; slot++) begin : g_saturated
    assign saturated[slot] = valid_r[7] && (out_of_range(
        shifted_re_r[slot]
    ) || out_of_range(
        shifted_im_r[slot]
    ));
  end

  assign o_valid = valid_r[8];
  assign o_data  = data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_group_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |=> !i_valid;
  endproperty
  a_group_spacing :
  assert property (p_group_spacing)
  else $error("cdm_fft_butterfly: groups closer than two clocks");

  // Saturation only trims the few LSBs the growth bound leaves open
  for (genvar slot = 0; slot < BANKS; slot++) begin : g_saturation_check
    property p_saturation_small;
      @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      saturated[slot] |-> (shifted_re_r[slot] <= ROUNDED_W'(SAT_MAX + 16))
        && (shifted_re_r[slot] >= -ROUNDED_W'(SAT_MAX + 16))
        && (shifted_im_r[slot] <= ROUNDED_W'(SAT_MAX + 16))
        && (shifted_im_r[slot] >= -ROUNDED_W'(SAT_MAX + 16));
    endproperty
    a_saturation_small :
    assert property (p_saturation_small)
    else $error("cdm_fft_butterfly: block shift too small for stage growth");
  end
`endif

endmodule
