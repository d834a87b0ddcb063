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

  localparam int unsigned DEPTH = 7;
  localparam int signed ROUND_PROD = 1 << (TW_FRAC_W - GUARD_FRAC_W - 1);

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
  logic signed [PROD_W-1:0] re_cos_r[2];
  logic signed [PROD_W-1:0] im_sin_r[2];
  logic signed [PROD_W-1:0] im_cos_r[2];
  logic signed [PROD_W-1:0] re_sin_r[2];

  for (genvar lane = 0; lane < 2; lane++) begin : g_multiply
    cplx_t                    word;
    logic                     bypass;
    logic signed [PROD_W-1:0] re_cos;
    logic signed [PROD_W-1:0] im_sin;
    logic signed [PROD_W-1:0] im_cos;
    logic signed [PROD_W-1:0] re_sin;

    assign word   = word_r[lane];
    assign bypass = word_bypass_r[lane];
    assign re_cos = PROD_W'(word.re) * PROD_W'(i_twiddle[lane].cos);
    assign im_sin = PROD_W'(word.im) * PROD_W'(i_twiddle[lane].sin);
    assign im_cos = PROD_W'(word.im) * PROD_W'(i_twiddle[lane].cos);
    assign re_sin = PROD_W'(word.re) * PROD_W'(i_twiddle[lane].sin);

    // Exponent 0 bypasses the table value 32767 to keep the word exact
    always_ff @(posedge i_clk) begin
      re_cos_r[lane] <= bypass ? (PROD_W'(word.re) <<< TW_FRAC_W) : re_cos;
      im_sin_r[lane] <= bypass ? '0 : im_sin;
      im_cos_r[lane] <= bypass ? (PROD_W'(word.im) <<< TW_FRAC_W) : im_cos;
      re_sin_r[lane] <= bypass ? '0 : re_sin;
    end
  end

  // ---------------------------------------------------------------------------
  // Combine and round to two fraction bits
  // ---------------------------------------------------------------------------
  // x * (cos - j sin) = (re*cos + im*sin) + j (im*cos - re*sin)
  rot_t rotated_r[BANKS];

  for (genvar lane = 0; lane < 2; lane++) begin : g_combine
    logic signed [PROD_W:0] sum_re;
    logic signed [PROD_W:0] sum_im;
    rot_t                   rotated;

    assign sum_re     = (PROD_W + 1)'(re_cos_r[lane]) + (PROD_W + 1)'(im_sin_r[lane]) + ROUND_PROD;
    assign sum_im     = (PROD_W + 1)'(im_cos_r[lane]) - (PROD_W + 1)'(re_sin_r[lane]) + ROUND_PROD;
    assign rotated.re = ROT_W'(sum_re >>> (TW_FRAC_W - GUARD_FRAC_W));
    assign rotated.im = ROT_W'(sum_im >>> (TW_FRAC_W - GUARD_FRAC_W));

    always_ff @(posedge i_clk) begin
      if (valid_r[1]) begin
        rotated_r[lane] <= rotated;
      end
      if (valid_r[2]) begin
        rotated_r[2+lane] <= rotated;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First adder level
  // ---------------------------------------------------------------------------
  sum1_t sum_a_r;
  sum1_t sum_b_r;
  sum1_t sum_c_r;
  sum1_t sum_d_r;

  always_ff @(posedge i_clk) begin
    sum_a_r.re <= SUM1_W'(rotated_r[0].re) + SUM1_W'(rotated_r[2].re);
    sum_a_r.im <= SUM1_W'(rotated_r[0].im) + SUM1_W'(rotated_r[2].im);
    sum_b_r.re <= SUM1_W'(rotated_r[0].re) - SUM1_W'(rotated_r[2].re);
    sum_b_r.im <= SUM1_W'(rotated_r[0].im) - SUM1_W'(rotated_r[2].im);
    sum_c_r.re <= SUM1_W'(rotated_r[1].re) + SUM1_W'(rotated_r[3].re);
    sum_c_r.im <= SUM1_W'(rotated_r[1].im) + SUM1_W'(rotated_r[3].im);
    sum_d_r.re <= SUM1_W'(rotated_r[1].re) - SUM1_W'(rotated_r[3].re);
    sum_d_r.im <= SUM1_W'(rotated_r[1].im) - SUM1_W'(rotated_r[3].im);
  end

  // ---------------------------------------------------------------------------
  // Second adder level
  // ---------------------------------------------------------------------------
  // Radix-2 groups hold two pairs, (slot 0, slot 2) and (slot 1, slot 3), and
  // leave the first level untouched.
  sum2_t sum_nxt[BANKS];
  sum2_t sum_r  [BANKS];

  always_comb begin
    if (i_radix2) begin
      sum_nxt[0] = '{re: SUM2_W'(sum_a_r.re), im: SUM2_W'(sum_a_r.im)};
      sum_nxt[1] = '{re: SUM2_W'(sum_c_r.re), im: SUM2_W'(sum_c_r.im)};
      sum_nxt[2] = '{re: SUM2_W'(sum_b_r.re), im: SUM2_W'(sum_b_r.im)};
      sum_nxt[3] = '{re: SUM2_W'(sum_d_r.re), im: SUM2_W'(sum_d_r.im)};
    end else begin
      sum_nxt[0].re = SUM2_W'(sum_a_r.re) + SUM2_W'(sum_c_r.re);
      sum_nxt[0].im = SUM2_W'(sum_a_r.im) + SUM2_W'(sum_c_r.im);
      sum_nxt[1].re = SUM2_W'(sum_b_r.re) + SUM2_W'(sum_d_r.im);
      sum_nxt[1].im = SUM2_W'(sum_b_r.im) - SUM2_W'(sum_d_r.re);
      sum_nxt[2].re = SUM2_W'(sum_a_r.re) - SUM2_W'(sum_c_r.re);
      sum_nxt[2].im = SUM2_W'(sum_a_r.im) - SUM2_W'(sum_c_r.im);
      sum_nxt[3].re = SUM2_W'(sum_b_r.re) - SUM2_W'(sum_d_r.im);
      sum_nxt[3].im = SUM2_W'(sum_b_r.im) + SUM2_W'(sum_d_r.re);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum_nxt;
  end

  // ---------------------------------------------------------------------------
  // Block shift, round and saturate
  // ---------------------------------------------------------------------------
  cplx_t data_r[BANKS];
  logic saturated[BANKS];

  function automatic sample_t shift_round(input logic signed [SUM2_W-1:0] value,
                                          input logic [SHIFT_W-1:0] shift, output logic clipped);
    logic signed [SUM2_W:0] rounded;
    logic signed [SUM2_W:0] shifted;
    int unsigned            amount;
    amount  = GUARD_FRAC_W + 32'(shift);
    rounded = (SUM2_W + 1)'(value) + ((SUM2_W + 1)'(1) <<< (amount - 1));
    shifted = rounded >>> amount;
    clipped = 1'b1;
    if (shifted > (SUM2_W + 1)'(SAT_MAX)) begin
      return sample_t'(SAT_MAX);
    end else if (shifted < -(SUM2_W + 1)'(SAT_MAX)) begin
      return sample_t'(-SAT_MAX);
    end
    clipped = 1'b0;
    return sample_t'(shifted);
  endfunction

  for (genvar slot = 0; slot < BANKS; slot++) begin : g_round
    logic  clipped_re;
    logic  clipped_im;
    cplx_t rounded;

    always_comb begin
      rounded.re = shift_round(sum_r[slot].re, i_shift, clipped_re);
      rounded.im = shift_round(sum_r[slot].im, i_shift, clipped_im);
    end

    always_ff @(posedge i_clk) begin
      data_r[slot] <= rounded;
    end

    assign saturated[slot] = valid_r[5] && (clipped_re || clipped_im);
  end

  assign o_valid = valid_r[6];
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
      saturated[slot] |-> ((sum_r[slot].re >>> (GUARD_FRAC_W + 32'(i_shift))) <= SUM2_W'(SAT_MAX + 16))
        && ((sum_r[slot].re >>> (GUARD_FRAC_W + 32'(i_shift))) >= -SUM2_W'(SAT_MAX + 16))
        && ((sum_r[slot].im >>> (GUARD_FRAC_W + 32'(i_shift))) <= SUM2_W'(SAT_MAX + 16))
        && ((sum_r[slot].im >>> (GUARD_FRAC_W + 32'(i_shift))) >= -SUM2_W'(SAT_MAX + 16));
    endproperty
    a_saturation_small :
    assert property (p_saturation_small)
    else $error("cdm_fft_butterfly: block shift too small for stage growth");
  end
`endif

endmodule
