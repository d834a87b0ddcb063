// =============================================================================
// cdm_trk_profile.sv : profile extent, edge hold and timing error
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
    input  logic        [        3:0] i_hold_count,
    input  logic                      i_accept,
    input  logic        [        3:0] i_max_step,
    input  logic        [        7:0] i_forget,
    input  logic        [        3:0] i_read_log2,
    input  logic        [        7:0] i_read_margin,
    input  centroid_t                 i_centroid,
    output reading_t                  o_reading,
    output logic                      o_read_move,
    output logic                      o_valid,
    output logic                      o_usable,
    output logic                      o_jump,
    output logic                      o_fits,
    output logic                      o_guard_fit,
    output logic signed [ERROR_W-1:0] o_error,
    output extent_t                   o_extent,
    output logic        [  SEQ_W-1:0] o_seq
);

  localparam int unsigned POWER_W = 32;
  localparam int unsigned POS_W = FFT_ADDR_W;
  localparam int unsigned THIRDS_W = FFT_ADDR_W + 3;
  localparam int unsigned PLACE_W = POS_W + 4;

  // ---------------------------------------------------------------------------
  // Profile frame
  // ---------------------------------------------------------------------------
  // Positions are in thirds of a sample, v = (2t + 3W - 3Ng/2 + Nu/2) mod Nu,
  // so the centred range Ng/2 - Nu/6 to Ng/2 + Nu/6 maps onto v = 0 to Nu - 1.
  // The anchor later moves the range to start at a, taking v - a mod Nu.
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
  logic   [    POS_W-1:0] shift_r;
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
      shift_r     <= '0;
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
        shift_r <= i_ir_desc.win_shift;
        mode_r  <= i_ir_desc.mode;
        guard_r <= i_ir_desc.guard;
        o_seq   <= i_ir_desc.seq;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap scan
  // ---------------------------------------------------------------------------
  logic                      scan_valid;
  logic                      scan_last;
  logic        [POWER_W-1:0] scan_power;
  logic signed [PLACE_W-1:0] tap_place;
  logic                      tap_above;
  logic signed [PLACE_W-1:0] range_start;
  logic signed [PLACE_W-1:0] range_end;
  logic                      scan_done;
  logic                      scan_usable;
  logic signed [PLACE_W-1:0] own_first;
  logic signed [PLACE_W-1:0] own_last;

  cdm_trk_scan #(
      .POS_W  (POS_W),
      .PLACE_W(PLACE_W),
      .POWER_W(POWER_W)
  ) u_scan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_hold         (i_hold),
      .i_profile_first(i_ir_valid && i_ir.first),
      .i_tap_valid    (tap_valid_r),
      .i_tap_last     (tap_last_r),
      .i_tap          (tap_r),
      .i_tap_data     (tap_data_r),
      .i_base         (base_r),
      .i_mask         (mask_r),
      .i_level        (i_level),
      .i_range_start  (range_start),
      .o_tap_valid    (scan_valid),
      .o_tap_last     (scan_last),
      .o_tap_power    (scan_power),
      .o_tap_place    (tap_place),
      .o_tap_above    (tap_above),
      .o_range_end    (range_end),
      .o_done         (scan_done),
      .o_usable       (scan_usable),
      .o_first        (own_first),
      .o_last         (own_last)
  );

  // ---------------------------------------------------------------------------
  // Edge hold
  // ---------------------------------------------------------------------------
  // The held edges stay in the frame of the window that set them. At the
  // first tap of a profile they are moved by 3 thirds per sample of window
  // shift into the new frame, and an edge that leaves the range is dropped.
  localparam int unsigned DELTA_W = POS_W + 1;
  localparam int unsigned MOVED_W = PLACE_W;
  // Two samples in thirds
  localparam logic signed [MOVED_W-1:0] NEAR = MOVED_W'(6);
  localparam logic signed [PLACE_W-1:0] FIT_MARGIN = PLACE_W'(6);

  logic                      frame_go_r;
  logic                      delta_go_r;
  logic                      thirds_go_r;
  logic        [  POS_W-1:0] delta_mod_r;
  logic signed [DELTA_W-1:0] delta_r;
  logic signed [MOVED_W-1:0] delta_thirds_r;
  logic signed [MOVED_W-1:0] moved_first_r;
  logic signed [MOVED_W-1:0] moved_last_r;
  logic                      held_valid_r;
  logic signed [MOVED_W-1:0] held_first_r;
  logic signed [MOVED_W-1:0] held_last_r;
  logic        [  POS_W-1:0] held_shift_r;
  logic        [        3:0] first_age_r;
  logic        [        3:0] last_age_r;
  logic        [        3:0] hold_count_r;
  logic        [        3:0] gathered_r;
  logic                      window_valid_r;
  logic signed [MOVED_W-1:0] window_held_first_r;
  logic signed [MOVED_W-1:0] window_held_last_r;
  logic signed [MOVED_W-1:0] window_moved_first_r;
  logic signed [MOVED_W-1:0] window_moved_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      frame_go_r           <= 1'b0;
      delta_go_r           <= 1'b0;
      thirds_go_r          <= 1'b0;
      delta_mod_r          <= '0;
      delta_r              <= '0;
      delta_thirds_r       <= '0;
      moved_first_r        <= '0;
      moved_last_r         <= '0;
      hold_count_r         <= '0;
      window_moved_first_r <= '0;
      window_moved_last_r  <= '0;
    end else begin
      frame_go_r   <= i_ir_valid && i_ir.first;
      delta_go_r   <= frame_go_r;
      thirds_go_r  <= delta_go_r;
      hold_count_r <= i_hold_count;
      if (frame_go_r) begin
        delta_mod_r <= (shift_r - held_shift_r) & mask_r;
      end
      if (delta_go_r) begin
        delta_r <= (delta_mod_r > (mask_r >> 1)) ? $signed({1'b0, delta_mod_r} + ~{1'b0, mask_r}) :
            $signed({1'b0, delta_mod_r});
      end
      if (thirds_go_r) begin
        delta_thirds_r <= MOVED_W'(delta_r) + MOVED_W'(delta_r <<< 1);
      end
      moved_first_r <= held_first_r + delta_thirds_r;
      moved_last_r <= held_last_r + delta_thirds_r;
      window_moved_first_r <= window_held_first_r + delta_thirds_r;
      window_moved_last_r <= window_held_last_r + delta_thirds_r;
    end
  end

  // An edge that the profile reaches, passes or comes within two samples of
  // is taken from the profile. One that it falls further short of is held for
  // hold_count profiles and then moves halfway to the profile's edge at every
  // profile. The two samples keep a path whose edge tap wanders with its
  // fading from ageing the edge it set.
  logic                      edge_go_r;
  logic                      edge_usable_r;
  logic signed [MOVED_W-1:0] edge_first_r;
  logic signed [MOVED_W-1:0] edge_last_r;
  logic                      first_kept_r;
  logic                      last_kept_r;
  logic        [  POS_W-1:0] first_gap_r;
  logic        [  POS_W-1:0] last_gap_r;
  logic                      select_go_r;
  logic                      select_usable_r;
  logic signed [MOVED_W-1:0] select_first_r;
  logic signed [MOVED_W-1:0] select_last_r;
  logic signed [MOVED_W-1:0] first_gap_wide;
  logic signed [MOVED_W-1:0] last_gap_wide;
  logic                      first_in_range;
  logic                      last_in_range;
  logic                      hold_on;

  assign first_gap_wide = own_first - moved_first_r;
  assign last_gap_wide  = moved_last_r - own_last;
  assign first_in_range = (moved_first_r >= range_start) && (moved_first_r <= range_end);
  assign last_in_range  = (moved_last_r >= range_start) && (moved_last_r <= range_end);
  assign hold_on        = held_valid_r && (hold_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      edge_go_r       <= 1'b0;
      edge_usable_r   <= 1'b0;
      edge_first_r    <= '0;
      edge_last_r     <= '0;
      first_kept_r    <= 1'b0;
      last_kept_r     <= 1'b0;
      first_gap_r     <= '0;
      last_gap_r      <= '0;
      select_go_r     <= 1'b0;
      select_usable_r <= 1'b0;
      select_first_r  <= '0;
      select_last_r   <= '0;
      held_valid_r    <= 1'b0;
      held_first_r    <= '0;
      held_last_r     <= '0;
      held_shift_r    <= '0;
      first_age_r     <= '0;
      last_age_r      <= '0;
      gathered_r      <= '0;
    end else begin
      edge_go_r   <= scan_done;
      select_go_r <= edge_go_r;

      // Gap of each held edge beyond the profile's own
      if (scan_done) begin
        edge_usable_r <= scan_usable && i_accept;
        edge_first_r  <= own_first;
        edge_last_r   <= own_last;
        first_kept_r  <= hold_on && first_in_range && (first_gap_wide > NEAR);
        last_kept_r   <= hold_on && last_in_range && (last_gap_wide > NEAR);
        first_gap_r   <= POS_W'(first_gap_wide);
        last_gap_r    <= POS_W'(last_gap_wide);
      end

      // Held, decayed or fresh edges
      if (edge_go_r) begin
        select_usable_r <= edge_usable_r;
        if (!first_kept_r) begin
          select_first_r <= edge_first_r;
        end else if (first_age_r < hold_count_r) begin
          select_first_r <= edge_first_r - $signed(MOVED_W'(first_gap_r));
        end else begin
          select_first_r <= edge_first_r - $signed(MOVED_W'(first_gap_r >> 1));
        end
        if (!last_kept_r) begin
          select_last_r <= edge_last_r;
        end else if (last_age_r < hold_count_r) begin
          select_last_r <= edge_last_r + $signed(MOVED_W'(last_gap_r));
        end else begin
          select_last_r <= edge_last_r + $signed(MOVED_W'(last_gap_r >> 1));
        end
      end

      if (select_go_r && select_usable_r) begin
        held_valid_r <= 1'b1;
        held_first_r <= select_first_r;
        held_last_r  <= select_last_r;
        held_shift_r <= shift_r;
        if (gathered_r != '1) begin
          gathered_r <= gathered_r + 1'b1;
        end
      end
      if (edge_go_r && edge_usable_r) begin
        if (!first_kept_r) begin
          first_age_r <= '0;
        end else if (first_age_r < hold_count_r) begin
          first_age_r <= first_age_r + 1'b1;
        end
        if (!last_kept_r) begin
          last_age_r <= '0;
        end else if (last_age_r < hold_count_r) begin
          last_age_r <= last_age_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window extent
  // ---------------------------------------------------------------------------
  // The window edges narrow to the chosen ones only when the union of the two
  // pairs would leave the guard span, when a moved edge leaves the read range
  // or after forget profiles beyond the chosen edge. A path that fades for
  // longer than the hold therefore does not pull the window away from the
  // place it will return to.
  localparam int unsigned AGE_W = 8;

  logic        [  POS_W-1:0] fit_low_r;
  logic        [  POS_W-1:0] fit_high_r;
  logic                      window_fit_r;
  logic                      window_go_r;
  logic                      window_usable_r;
  logic                      window_gathered_r;
  logic signed [MOVED_W-1:0] window_first_r;
  logic signed [MOVED_W-1:0] window_last_r;
  logic        [  AGE_W-1:0] window_first_age_r;
  logic        [  AGE_W-1:0] window_last_age_r;
  logic        [  AGE_W-1:0] forget_r;
  logic                      window_union_fits;
  logic                      window_first_kept;
  logic                      window_last_kept;
  logic signed [MOVED_W-1:0] window_first_gap;
  logic signed [MOVED_W-1:0] window_last_gap;
  logic                      gathered;

  // After a restart the first hold_count - 1 profiles with an extent only
  // gather edges, so that the first move sees a path that was in a fade.
  assign gathered = 5'(gathered_r) + 5'd1 >= 5'(hold_count_r);

  assign window_first_gap = select_first_r - window_moved_first_r;
  assign window_last_gap = window_moved_last_r - select_last_r;
  assign window_union_fits = window_fit_r && (select_first_r >= $signed(
      PLACE_W'(fit_low_r)
  )) && (select_last_r <= $signed(
      PLACE_W'(fit_high_r)
  ));
  assign window_first_kept = window_union_fits && (window_first_gap > NEAR) &&
                             (window_first_age_r < forget_r);
  assign window_last_kept = window_union_fits && (window_last_gap > NEAR) &&
                            (window_last_age_r < forget_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      window_fit_r        <= 1'b0;
      window_go_r         <= 1'b0;
      window_usable_r     <= 1'b0;
      window_gathered_r   <= 1'b0;
      window_first_r      <= '0;
      window_last_r       <= '0;
      window_first_age_r  <= '0;
      window_last_age_r   <= '0;
      forget_r            <= '0;
      window_valid_r      <= 1'b0;
      window_held_first_r <= '0;
      window_held_last_r  <= '0;
    end else begin
      window_go_r <= select_go_r;
      forget_r    <= i_forget;

      // Moved window edges inside the read range and the guard span
      if (edge_go_r) begin
        window_fit_r <= window_valid_r && (window_moved_first_r >= range_start) &&
            (window_moved_last_r <= range_end) && (window_moved_first_r >= $signed(
            PLACE_W'(fit_low_r))) && (window_moved_last_r <= $signed(PLACE_W'(fit_high_r)));
      end

      if (select_go_r) begin
        window_usable_r   <= select_usable_r;
        window_gathered_r <= gathered;
        window_first_r    <= window_first_kept ? window_moved_first_r : select_first_r;
        window_last_r     <= window_last_kept ? window_moved_last_r : select_last_r;
      end
      if (select_go_r && select_usable_r) begin
        if (!window_first_kept) begin
          window_first_age_r <= '0;
        end else if (window_first_age_r != '1) begin
          window_first_age_r <= window_first_age_r + 1'b1;
        end
        if (!window_last_kept) begin
          window_last_age_r <= '0;
        end else if (window_last_age_r != '1) begin
          window_last_age_r <= window_last_age_r + 1'b1;
        end
      end

      if (window_go_r && window_usable_r) begin
        window_valid_r      <= 1'b1;
        window_held_first_r <= window_first_r;
        window_held_last_r  <= window_last_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error and extent
  // ---------------------------------------------------------------------------
  // e = (v_first + v_last - Nu)*8/3 in 1/16 sample, centre in samples
  // (v_first + v_last + 3Ng - Nu)/6 and span (v_last - v_first)/3, each
  // rounded to nearest with a constant reciprocal.
  localparam int unsigned SUM_W = PLACE_W + 1;
  localparam int unsigned SCALE_W = 18;
  localparam int unsigned WIDE_W = SUM_W + SCALE_W + 1;
  localparam logic [SCALE_W-1:0] EIGHT_THIRDS = SCALE_W'(43691);  // 2^14 * 8/3
  localparam logic [SCALE_W-1:0] ONE_SIXTH = SCALE_W'(10923);  // 2^16 / 6
  localparam logic [SCALE_W-1:0] ONE_THIRD = SCALE_W'(21845);  // 2^16 / 3

  logic                       pair_go_r;
  logic                       pair_usable_r;
  logic                       pair_misfit_r;
  logic                       sixths_misfit_r;
  logic                       scale_jump_r;
  logic                       scale_misfit_r;
  logic signed [   SUM_W-1:0] far_r;
  logic signed [   SUM_W-1:0] window_sum_r;
  logic signed [   SUM_W-1:0] centre_offset_r;
  logic                       scale_go_r;
  logic                       scale_usable_r;
  logic signed [   SUM_W-1:0] error_sixths_r;
  logic signed [   SUM_W-1:0] centre_sixths_r;
  logic        [   SUM_W-1:0] span_thirds_r;
  logic signed [  WIDE_W-1:0] error_wide_r;
  logic signed [  WIDE_W-1:0] centre_wide_r;
  logic signed [  WIDE_W-1:0] span_wide_r;
  logic                       result_go_r;
  logic signed [ PLACE_W-1:0] span_low_r;
  logic signed [ PLACE_W-1:0] span_high_r;
  logic        [THIRDS_W-1:0] guard_now;
  // verilator lint_off UNUSEDSIGNAL
  logic        [THIRDS_W-1:0] useful_now;
  // verilator lint_on UNUSEDSIGNAL

  assign guard_now  = guard_samples(mode_r, guard_r);
  assign useful_now = useful_samples(mode_r);

  // One add a stage: the edge sum first, then the offsets, which depend on
  // the mode and guard alone and are registered apart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pair_go_r       <= 1'b0;
      pair_usable_r   <= 1'b0;
      span_low_r      <= '0;
      span_high_r     <= '0;
      pair_misfit_r   <= 1'b0;
      sixths_misfit_r <= 1'b0;
      scale_jump_r    <= 1'b0;
      scale_misfit_r  <= 1'b0;
      fit_low_r       <= '0;
      fit_high_r      <= '0;
      far_r           <= '0;
      window_sum_r    <= '0;
      centre_offset_r <= '0;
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
      pair_go_r       <= window_go_r;
      scale_go_r      <= pair_go_r;
      result_go_r     <= scale_go_r;
      centre_offset_r <= SUM_W'(3 * guard_now) - SUM_W'(useful_now);
      fit_low_r       <= POS_W'(useful_now >> 1) - POS_W'((3 * guard_now) >> 1);
      fit_high_r      <= POS_W'(useful_now >> 1) + POS_W'((3 * guard_now) >> 1);
      span_low_r      <= $signed(PLACE_W'(fit_low_r)) - FIT_MARGIN;
      span_high_r     <= $signed(PLACE_W'(fit_high_r)) + FIT_MARGIN;
      far_r           <= SUM_W'(6 * i_max_step + 3);
      if (window_go_r) begin
        pair_usable_r <= window_usable_r && window_gathered_r;
        pair_misfit_r <= (select_first_r < $signed(
            PLACE_W'(fit_low_r)
        )) || (select_last_r > $signed(
            PLACE_W'(fit_high_r)
        ));
        window_sum_r <= SUM_W'(window_first_r) + SUM_W'(window_last_r);
        span_thirds_r <= SUM_W'(window_last_r - window_first_r);
      end
      if (pair_go_r) begin
        scale_usable_r  <= pair_usable_r;
        sixths_misfit_r <= pair_misfit_r;
        error_sixths_r  <= $signed(window_sum_r) - $signed(SUM_W'(useful_now));
        centre_sixths_r <= $signed(window_sum_r) + centre_offset_r;
      end
      if (scale_go_r) begin
        scale_jump_r <= sixths_misfit_r && ((error_sixths_r > far_r) || (error_sixths_r < -far_r));
        scale_misfit_r <= sixths_misfit_r;
        error_wide_r <= error_sixths_r * $signed({1'b0, EIGHT_THIRDS});
        centre_wide_r <= centre_sixths_r * $signed({1'b0, ONE_SIXTH});
        span_wide_r <= $signed({1'b0, span_thirds_r}) * $signed({1'b0, ONE_THIRD});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Guard span fit
  // ---------------------------------------------------------------------------
  // The fit is judged on the profile's own edges, not on the held ones. A held
  // edge is a path that may have gone, and after a switch-off the window
  // moves away from it. The margin takes the main lobe of a path that sits
  // exactly on the guard edge, plus the one-sample dead band of the loop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_guard_fit <= 1'b0;
    end else if (edge_go_r && edge_usable_r) begin
      o_guard_fit <= (edge_first_r >= span_low_r) && (edge_last_r <= span_high_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Read-range anchor
  // ---------------------------------------------------------------------------
  // fit_low_r is Nu/2 - 3Ng/2, the part of the range before the anchor path.
  // verilator lint_off UNUSEDSIGNAL
  logic anchor_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic reread;
  logic reread_r;

  cdm_trk_anchor #(
      .POS_W  (POS_W),
      .PLACE_W(PLACE_W)
  ) u_anchor (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_forget     (i_forget),
      .i_pre        (fit_low_r),
      .i_mask       (mask_r),
      .i_delta      (delta_thirds_r),
      .i_update     (select_go_r && select_usable_r && gathered),
      .i_first      (select_first_r),
      .i_last       (select_last_r),
      .i_own_first  (edge_first_r),
      .i_read_log2  (i_read_log2),
      .i_read_margin(i_read_margin),
      .i_tap_valid  (scan_valid && !i_hold),
      .i_tap_last   (scan_last),
      .i_tap_above  (tap_above),
      .i_tap_power  (scan_power),
      .i_tap_place  (tap_place),
      .i_centroid   (i_centroid),
      .o_valid      (anchor_valid),
      .o_start      (range_start),
      .o_read_move  (reread),
      .o_reading    (o_reading)
  );

  assign o_read_move = reread;

  // Reading move, flagged on the next extent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      reread_r <= 1'b0;
    end else if (reread) begin
      reread_r <= 1'b1;
    end else if (result_go_r && scale_usable_r) begin
      reread_r <= 1'b0;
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
      o_jump   <= 1'b0;
      o_fits   <= 1'b0;
      o_error  <= '0;
      o_extent <= '0;
    end else begin
      o_valid <= result_go_r;
      if (result_go_r) begin
        o_usable <= scale_usable_r;
        o_jump   <= scale_usable_r && scale_jump_r;
        o_fits   <= !scale_misfit_r;
        if (scale_usable_r) begin
          o_error         <= ERROR_W'(error_rounded);
          o_extent.valid  <= 1'b1;
          o_extent.centre <= (FFT_ADDR_W + 1)'(centre_rounded);
          o_extent.span   <= FFT_ADDR_W'(span_rounded);
          o_extent.shift  <= shift_r;
          o_extent.reread <= reread_r;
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

  property p_held_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) held_valid_r |-> held_first_r <= held_last_r;
  endproperty
  a_held_order :
  assert property (p_held_order)
  else $error("cdm_trk_profile: held first edge after the held last edge");

  property p_window_covers;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
        window_go_r |-> (window_first_r <= select_first_r) && (window_last_r >= select_last_r);
  endproperty
  a_window_covers :
  assert property (p_window_covers)
  else $error("cdm_trk_profile: window extent narrower than the chosen extent");
`endif

endmodule
