// =============================================================================
// cdm_trk_signal.sv : pilot coherence test for a fade
// =============================================================================

module cdm_trk_signal
  import cdm_pkg::*;
#(
    parameter int unsigned SUM_W = 32,
    // A pass carries signal when |Z_upper| + |Z_lower| >= sum |z_p| / 2^COHERENCE_SHIFT
    parameter int unsigned COHERENCE_SHIFT = 1,
    // Clocks from the last product to i_pass_done, at least the product stages
    parameter int unsigned DONE_DELAY = 4
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_pass_start,
    input  logic                    i_product_valid,
    input  logic signed [SUM_W-1:0] i_product_re,
    input  logic signed [SUM_W-1:0] i_product_im,
    input  logic signed [BIN_W-1:0] i_product_centred,
    input  logic                    i_pass_done,
    output logic                    o_valid,
    output logic                    o_signal
);

  localparam int unsigned MAG_W = SUM_W + 2;

  // Magnitude as max + min/2, within 12 % of the true one for any angle,
  // so both sides of the comparison carry the same scale
  function automatic logic [MAG_W-1:0] rough_magnitude(input logic [SUM_W-1:0] larger,
                                                       input logic [SUM_W-1:0] smaller);
    return MAG_W'(larger) + MAG_W'(smaller >> 1);
  endfunction

  function automatic logic [SUM_W-1:0] absolute(input logic signed [SUM_W-1:0] value);
    return value[SUM_W-1] ? SUM_W'(-value) : SUM_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Product magnitudes and sums
  // ---------------------------------------------------------------------------
  logic                    abs_valid_r;
  logic        [SUM_W-1:0] abs_re_r;
  logic        [SUM_W-1:0] abs_im_r;
  logic                    order_valid_r;
  logic        [SUM_W-1:0] larger_r;
  logic        [SUM_W-1:0] smaller_r;
  logic                    mag_valid_r;
  logic        [MAG_W-1:0] mag_r;
  logic        [MAG_W-1:0] mag_sum_r;
  logic signed [SUM_W-1:0] upper_re_r;
  logic signed [SUM_W-1:0] upper_im_r;
  logic signed [SUM_W-1:0] lower_re_r;
  logic signed [SUM_W-1:0] lower_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      abs_valid_r   <= 1'b0;
      order_valid_r <= 1'b0;
      mag_valid_r   <= 1'b0;
    end else begin
      abs_valid_r   <= i_product_valid;
      order_valid_r <= abs_valid_r;
      mag_valid_r   <= order_valid_r;
    end
    abs_re_r  <= absolute(i_product_re);
    abs_im_r  <= absolute(i_product_im);
    larger_r  <= (abs_re_r > abs_im_r) ? abs_re_r : abs_im_r;
    smaller_r <= (abs_re_r > abs_im_r) ? abs_im_r : abs_re_r;
    mag_r     <= rough_magnitude(larger_r, smaller_r);
  end

  // The halves are summed apart, as for the sampling error, because a
  // sampling offset turns the edge pilots of 8K by up to 2.7 rad per symbol
  // and would cancel a sum over the whole band.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_pass_start) begin
      mag_sum_r  <= '0;
      upper_re_r <= '0;
      upper_im_r <= '0;
      lower_re_r <= '0;
      lower_im_r <= '0;
    end else begin
      if (mag_valid_r) begin
        mag_sum_r <= mag_sum_r + mag_r;
      end
      if (i_product_valid && !i_product_centred[BIN_W-1]) begin
        upper_re_r <= upper_re_r + i_product_re;
        upper_im_r <= upper_im_r + i_product_im;
      end
      if (i_product_valid && i_product_centred[BIN_W-1]) begin
        lower_re_r <= lower_re_r + i_product_re;
        lower_im_r <= lower_im_r + i_product_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Half-band magnitudes against the sum of magnitudes
  // ---------------------------------------------------------------------------
  logic             done_abs_r;
  logic             done_order_r;
  logic             done_mag_r;
  logic             done_add_r;
  logic [SUM_W-1:0] upper_abs_re_r;
  logic [SUM_W-1:0] upper_abs_im_r;
  logic [SUM_W-1:0] lower_abs_re_r;
  logic [SUM_W-1:0] lower_abs_im_r;
  logic [SUM_W-1:0] upper_larger_r;
  logic [SUM_W-1:0] upper_smaller_r;
  logic [SUM_W-1:0] lower_larger_r;
  logic [SUM_W-1:0] lower_smaller_r;
  logic [MAG_W-1:0] upper_mag_r;
  logic [MAG_W-1:0] lower_mag_r;
  logic [MAG_W-1:0] coherent_r;
  logic [MAG_W-1:0] spread_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_abs_r   <= 1'b0;
      done_order_r <= 1'b0;
      done_mag_r   <= 1'b0;
      done_add_r   <= 1'b0;
      o_valid      <= 1'b0;
      o_signal     <= 1'b0;
    end else begin
      done_abs_r   <= i_pass_done;
      done_order_r <= done_abs_r;
      done_mag_r   <= done_order_r;
      done_add_r   <= done_mag_r;
      o_valid      <= done_add_r;
      if (done_add_r) begin
        o_signal <= coherent_r >= spread_r;
      end
    end
    if (i_pass_done) begin
      upper_abs_re_r <= absolute(upper_re_r);
      upper_abs_im_r <= absolute(upper_im_r);
      lower_abs_re_r <= absolute(lower_re_r);
      lower_abs_im_r <= absolute(lower_im_r);
      spread_r       <= mag_sum_r >> COHERENCE_SHIFT;
    end
    upper_larger_r  <= (upper_abs_re_r > upper_abs_im_r) ? upper_abs_re_r : upper_abs_im_r;
    upper_smaller_r <= (upper_abs_re_r > upper_abs_im_r) ? upper_abs_im_r : upper_abs_re_r;
    lower_larger_r  <= (lower_abs_re_r > lower_abs_im_r) ? lower_abs_re_r : lower_abs_im_r;
    lower_smaller_r <= (lower_abs_re_r > lower_abs_im_r) ? lower_abs_im_r : lower_abs_re_r;
    upper_mag_r     <= rough_magnitude(upper_larger_r, upper_smaller_r);
    lower_mag_r     <= rough_magnitude(lower_larger_r, lower_smaller_r);
    coherent_r      <= upper_mag_r + lower_mag_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_done_after_products;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_product_valid |-> !i_pass_done [* DONE_DELAY];
  endproperty
  a_done_after_products :
  assert property (p_done_after_products)
  else $error("cdm_trk_signal: pass end before the last product magnitude");
`endif

endmodule
