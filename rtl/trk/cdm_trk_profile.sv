// =============================================================================
// cdm_trk_profile.sv : impulse-response scan, extent and timing error
// =============================================================================

module cdm_trk_profile
  import cdm_pkg::*;
#(
    parameter int unsigned ERROR_W = 20
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_hold,
    input  logic                      i_ir_valid,
    input  ir_beat_t                  i_ir,
    // verilator lint_off UNUSEDSIGNAL
    input  desc_t                     i_ir_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [        7:0] i_level,
    output logic                      o_valid,
    output logic                      o_usable,
    output logic signed [ERROR_W-1:0] o_error,
    output extent_t                   o_extent,
    output logic        [  SEQ_W-1:0] o_seq
);

  localparam int unsigned POWER_W = 32;
  localparam int unsigned POS_W = FFT_ADDR_W;
  localparam int unsigned THIRDS_W = FFT_ADDR_W + 3;

  // ---------------------------------------------------------------------------
  // Profile frame
  // ---------------------------------------------------------------------------
  // Positions are in thirds of a sample, v = (2t + 3W - 3Ng/2 + Nu/2) mod Nu,
  // so the scan range Ng/2 - Nu/6 to Ng/2 + Nu/6 maps onto v = 0 to Nu - 1.
  function automatic logic [THIRDS_W-1:0] guard_samples(input mode_e mode, input guard_e guard);
    logic [THIRDS_W-1:0] useful;
    useful = (mode == MODE_8K) ? THIRDS_W'(NU_8K) : THIRDS_W'(NU_2K);
    return useful >> (5 - 32'(guard));
  endfunction

  function automatic logic [THIRDS_W-1:0] useful_samples(input mode_e mode);
    return (mode == MODE_8K) ? THIRDS_W'(NU_8K) : THIRDS_W'(NU_2K);
  endfunction

  logic                   tap_valid_r;
  logic                   tap_last_r;
  logic   [IR_ADDR_W-1:0] tap_r;
  cplx_t                  tap_data_r;
  logic   [    POS_W-1:0] base_r;
  logic   [    POS_W-1:0] mask_r;
  mode_e                  mode_r;
  guard_e                 guard_r;
  // verilator lint_off UNUSEDSIGNAL
  logic   [ THIRDS_W-1:0] base_first;
  // verilator lint_on UNUSEDSIGNAL
  logic   [ THIRDS_W-1:0] guard_first;

  assign guard_first = guard_samples(i_ir_desc.mode, i_ir_desc.guard);
  assign base_first = 3 * THIRDS_W'(i_ir_desc.win_shift) - ((3 * guard_first) >> 1) +
                      (useful_samples(
      i_ir_desc.mode
  ) >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tap_valid_r <= 1'b0;
      tap_last_r  <= 1'b0;
      tap_r       <= '0;
      tap_data_r  <= '0;
      base_r      <= '0;
      mask_r      <= '0;
      mode_r      <= MODE_2K;
      guard_r     <= GUARD_1_32;
      o_seq       <= '0;
    end else begin
      tap_valid_r <= i_ir_valid;
      if (i_ir_valid) begin
        tap_last_r <= i_ir.last;
        tap_r      <= i_ir.tap;
        tap_data_r <= i_ir.data;
      end
      if (i_ir_valid && i_ir.first) begin
        base_r  <= POS_W'(base_first);
        mask_r  <= POS_W'(useful_samples(i_ir_desc.mode) - 1'b1);
        mode_r  <= i_ir_desc.mode;
        guard_r <= i_ir_desc.guard;
        o_seq   <= i_ir_desc.seq;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap power and position
  // ---------------------------------------------------------------------------
  logic                  square_valid_r;
  logic                  square_last_r;
  logic [2*SAMPLE_W-1:0] square_re_r;
  logic [2*SAMPLE_W-1:0] square_im_r;
  logic [     POS_W-1:0] square_pos_r;
  logic                  power_valid_r;
  logic                  power_last_r;
  logic [   POWER_W-1:0] power_r;
  logic [     POS_W-1:0] power_pos_r;
  logic [  2*SAMPLE_W:0] power_sum;

  assign power_sum = (2 * SAMPLE_W + 1)'(square_re_r) + (2 * SAMPLE_W + 1)'(square_im_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      square_valid_r <= 1'b0;
      power_valid_r  <= 1'b0;
    end else begin
      square_valid_r <= tap_valid_r;
      power_valid_r  <= square_valid_r;
    end
    square_last_r <= tap_last_r;
    square_re_r   <= (2 * SAMPLE_W)'($signed(tap_data_r.re) * $signed(tap_data_r.re));
    square_im_r   <= (2 * SAMPLE_W)'($signed(tap_data_r.im) * $signed(tap_data_r.im));
    square_pos_r  <= ({tap_r, 1'b0} + base_r) & mask_r;
    power_last_r  <= square_last_r;
    power_r       <= power_sum[2*SAMPLE_W] ? '1 : POWER_W'(power_sum);
    power_pos_r   <= square_pos_r;
  end

  // ---------------------------------------------------------------------------
  // Extent scan
  // ---------------------------------------------------------------------------
  // The level applies to the peak of the previous profile, because the
  // profile is read once and not stored.
  logic               peak_known_r;
  logic [POWER_W-1:0] last_peak_r;
  logic [POWER_W-1:0] peak_r;
  logic [POWER_W-1:0] threshold_r;
  logic               found_r;
  logic [  POS_W-1:0] first_pos_r;
  logic [  POS_W-1:0] last_pos_r;
  logic               scan_done_r;
  logic               scan_usable_r;
  logic [POWER_W+7:0] threshold_wide;
  logic [        7:0] level_r;
  logic [       23:0] part_high_r;
  logic [       23:0] part_low_r;
  logic               above;

  // The peak changes at the end of a profile and the level only by a
  // register write, so the split product is ready long before the next
  // profile's first tap.
  assign threshold_wide = {part_high_r, 16'b0} + (POWER_W + 8)'(part_low_r);
  assign above          = power_r >= threshold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      peak_known_r  <= 1'b0;
      last_peak_r   <= '0;
      peak_r        <= '0;
      threshold_r   <= '0;
      found_r       <= 1'b0;
      first_pos_r   <= '0;
      last_pos_r    <= '0;
      scan_done_r   <= 1'b0;
      scan_usable_r <= 1'b0;
      level_r       <= '0;
      part_high_r   <= '0;
      part_low_r    <= '0;
    end else begin
      scan_done_r <= 1'b0;
      // The level is registered here so that the control unit's wire does
      // not reach the threshold multiply.
      level_r     <= i_level;
      part_high_r <= last_peak_r[POWER_W-1:16] * level_r;
      part_low_r  <= last_peak_r[15:0] * level_r;
      if (i_ir_valid && i_ir.first) begin
        threshold_r <= POWER_W'(threshold_wide >> 8);
        peak_r      <= '0;
        found_r     <= 1'b0;
      end
      if (power_valid_r) begin
        if (power_r > peak_r) begin
          peak_r <= power_r;
        end
        if (above && peak_known_r) begin
          found_r <= 1'b1;
          if (!found_r || power_pos_r < first_pos_r) begin
            first_pos_r <= power_pos_r;
          end
          if (!found_r || power_pos_r > last_pos_r) begin
            last_pos_r <= power_pos_r;
          end
        end
        // A profile made during a fade leaves the peak of the last one
        // before it, so the first profile after the fade is read against
        // the channel and not against noise.
        if (power_last_r) begin
          scan_done_r   <= 1'b1;
          scan_usable_r <= peak_known_r && (found_r || above) && !i_hold;
          if (!i_hold) begin
            peak_known_r <= (power_r > peak_r) || (peak_r != '0);
            last_peak_r  <= (power_r > peak_r) ? power_r : peak_r;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error and extent
  // ---------------------------------------------------------------------------
  // e = (v_first + v_last - Nu)*8/3 in 1/16 sample, centre in samples
  // (v_first + v_last + 3Ng - Nu)/6 and span (v_last - v_first)/3, each
  // rounded to nearest with a constant reciprocal.
  localparam int unsigned SUM_W = POS_W + 2;
  localparam int unsigned SCALE_W = 18;
  localparam int unsigned WIDE_W = SUM_W + SCALE_W + 1;
  localparam logic [SCALE_W-1:0] EIGHT_THIRDS = SCALE_W'(43691);  // 2^14 * 8/3
  localparam logic [SCALE_W-1:0] ONE_SIXTH = SCALE_W'(10923);  // 2^16 / 6
  localparam logic [SCALE_W-1:0] ONE_THIRD = SCALE_W'(21845);  // 2^16 / 3

  logic                       scale_go_r;
  logic                       scale_usable_r;
  logic signed [   SUM_W-1:0] error_sixths_r;
  logic signed [   SUM_W-1:0] centre_sixths_r;
  logic        [   SUM_W-1:0] span_thirds_r;
  logic signed [  WIDE_W-1:0] error_wide_r;
  logic signed [  WIDE_W-1:0] centre_wide_r;
  logic signed [  WIDE_W-1:0] span_wide_r;
  logic                       result_go_r;
  logic        [THIRDS_W-1:0] guard_now;
  // verilator lint_off UNUSEDSIGNAL
  logic        [THIRDS_W-1:0] useful_now;
  // verilator lint_on UNUSEDSIGNAL

  assign guard_now  = guard_samples(mode_r, guard_r);
  assign useful_now = useful_samples(mode_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      scale_go_r      <= 1'b0;
      scale_usable_r  <= 1'b0;
      error_sixths_r  <= '0;
      centre_sixths_r <= '0;
      span_thirds_r   <= '0;
      result_go_r     <= 1'b0;
      error_wide_r    <= '0;
      centre_wide_r   <= '0;
      span_wide_r     <= '0;
    end else begin
      scale_go_r  <= scan_done_r;
      result_go_r <= scale_go_r;
      if (scan_done_r) begin
        scale_usable_r <= scan_usable_r;
        error_sixths_r <= SUM_W'(first_pos_r) + SUM_W'(last_pos_r) - SUM_W'(useful_now);
        centre_sixths_r <= SUM_W'(first_pos_r) + SUM_W'(last_pos_r) + SUM_W'(3 * guard_now) -
                           SUM_W'(useful_now);
        span_thirds_r <= SUM_W'(last_pos_r) - SUM_W'(first_pos_r);
      end
      if (scale_go_r) begin
        error_wide_r  <= error_sixths_r * $signed({1'b0, EIGHT_THIRDS});
        centre_wide_r <= centre_sixths_r * $signed({1'b0, ONE_SIXTH});
        span_wide_r   <= $signed({1'b0, span_thirds_r}) * $signed({1'b0, ONE_THIRD});
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic signed [WIDE_W-1:0] error_rounded;
  logic signed [WIDE_W-1:0] centre_rounded;
  logic signed [WIDE_W-1:0] span_rounded;
  // verilator lint_on UNUSEDSIGNAL

  assign error_rounded  = (error_wide_r + WIDE_W'(2 ** 13)) >>> 14;
  assign centre_rounded = (centre_wide_r + WIDE_W'(2 ** 15)) >>> 16;
  assign span_rounded   = (span_wide_r + WIDE_W'(2 ** 15)) >>> 16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_valid  <= 1'b0;
      o_usable <= 1'b0;
      o_error  <= '0;
      o_extent <= '0;
    end else begin
      o_valid <= result_go_r;
      if (result_go_r) begin
        o_usable <= scale_usable_r;
        if (scale_usable_r) begin
          o_error         <= ERROR_W'(error_rounded);
          o_extent.valid  <= 1'b1;
          o_extent.centre <= (FFT_ADDR_W + 1)'(centre_rounded);
          o_extent.span   <= FFT_ADDR_W'(span_rounded);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_tap_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_ir_valid |=> !i_ir_valid;
  endproperty
  a_tap_spacing :
  assert property (p_tap_spacing)
  else $error("cdm_trk_profile: taps on consecutive clocks");
`endif

endmodule
