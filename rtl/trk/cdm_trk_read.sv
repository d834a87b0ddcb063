// =============================================================================
// cdm_trk_read.sv : profile reading chosen by the correlator centroid
// =============================================================================

module cdm_trk_read
  import cdm_pkg::*;
#(
    parameter int unsigned POS_W   = FFT_ADDR_W,
    parameter int unsigned PLACE_W = FFT_ADDR_W + 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_restart,
    input  logic                      i_move,
    input  logic signed [PLACE_W-1:0] i_move_step,
    input  logic                      i_enable,
    input  logic        [        3:0] i_log2,
    input  logic        [        7:0] i_margin,
    input  logic        [  POS_W-1:0] i_mask,
    input  logic        [  POS_W-1:0] i_pre,
    input  logic signed [PLACE_W-1:0] i_start,
    input  logic                      i_tap_valid,
    input  logic                      i_tap_last,
    input  logic                      i_tap_above,
    input  logic        [       31:0] i_tap_power,
    input  logic signed [PLACE_W-1:0] i_tap_place,
    // verilator lint_off UNUSEDSIGNAL
    input  centroid_t                 i_centroid,
    // verilator lint_on UNUSEDSIGNAL
    output logic                      o_move,
    output logic signed [PLACE_W-1:0] o_offset,
    output reading_t                  o_reading
);

  localparam int unsigned BINS = 64;
  // A candidate path holds at least 1/32 of the gathered power
  localparam int unsigned SHARE_LOG2 = 5;
  localparam int unsigned BIN_INDEX_W = 6;
  localparam int unsigned WEIGHT_W = 10;
  localparam int unsigned BIN_SUM_W = 25;
  localparam int unsigned TOTAL_W = 31;
  localparam int unsigned MOMENT_W = 48;
  localparam int unsigned MOMENT_LOW_W = 24;
  localparam int unsigned PRODUCT_W = WEIGHT_W + POS_W;
  localparam int unsigned NORM_W = 15;
  localparam int unsigned CROSS_W = 32;
  localparam int unsigned PROFILE_COUNT_W = 10;

  // ---------------------------------------------------------------------------
  // Mode geometry
  // ---------------------------------------------------------------------------
  logic       mode_8k;
  logic [3:0] useful_log2;
  logic [3:0] bin_log2;

  assign mode_8k     = i_mask[POS_W-1];
  assign useful_log2 = mode_8k ? 4'd13 : 4'd11;
  assign bin_log2    = useful_log2 - 4'(BIN_INDEX_W);

  function automatic logic [5:0] leading_one(input logic [31:0] value);
    logic [5:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) position = 6'(bit_index);
    end
    return position;
  endfunction

  // ---------------------------------------------------------------------------
  // Gather state
  // ---------------------------------------------------------------------------
  logic                       gather_clear;
  logic                       eval_done;
  logic                       eval_busy_r;
  logic [PROFILE_COUNT_W-1:0] profiles_r;
  logic [PROFILE_COUNT_W-1:0] profile_limit;
  logic [      BIN_SUM_W-1:0] bins_r        [BINS];
  logic [        TOTAL_W-1:0] total_r;
  logic [       MOMENT_W-1:0] moment_r;

  assign profile_limit = PROFILE_COUNT_W'(2) << i_log2;

  // ---------------------------------------------------------------------------
  // Tap weight
  // ---------------------------------------------------------------------------
  // Every tap power is scaled so that the peak of the previous profile sits
  // at the top of a 10-bit weight, and a stronger tap saturates.
  logic               peak_done_r;
  logic               scale_known_r;
  logic        [31:0] peak_r;
  logic        [31:0] peak_final_r;
  logic signed [ 6:0] scale_r;
  logic        [31:0] peak_next;

  assign peak_next = (i_tap_power > peak_r) ? i_tap_power : peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      peak_done_r   <= 1'b0;
      scale_known_r <= 1'b0;
      peak_r        <= '0;
      peak_final_r  <= '0;
      scale_r       <= '0;
    end else begin
      peak_done_r <= i_tap_valid && i_tap_last;
      if (i_tap_valid) begin
        peak_r <= i_tap_last ? '0 : peak_next;
        if (i_tap_last) begin
          peak_final_r <= peak_next;
        end
      end
      if (peak_done_r && peak_final_r != '0) begin
        scale_known_r <= 1'b1;
        scale_r       <= $signed({1'b0, leading_one(peak_final_r)}) - 7'sd9;
      end
    end
  end

  logic                   weigh_valid_r;
  logic                   weigh_last_r;
  logic [   WEIGHT_W-1:0] weight_r;
  logic [      POS_W-1:0] weigh_offset_r;
  logic [BIN_INDEX_W-1:0] weigh_bin_r;
  logic [           47:0] scaled;
  logic [      POS_W-1:0] offset;

  always_comb begin
    if (scale_r >= 0) begin
      scaled = 48'(i_tap_power) >> scale_r;
    end else begin
      scaled = 48'(i_tap_power) << (-scale_r);
    end
  end

  assign offset = POS_W'(i_tap_place - i_start) & i_mask;

  // Range start of the last gathered profile, the frame of its taps
  logic signed [PLACE_W-1:0] scan_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      scan_start_r <= '0;
    end else if (i_tap_valid && i_tap_last) begin
      scan_start_r <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      weigh_valid_r  <= 1'b0;
      weigh_last_r   <= 1'b0;
      weight_r       <= '0;
      weigh_offset_r <= '0;
      weigh_bin_r    <= '0;
    end else begin
      weigh_valid_r <= i_tap_valid && i_enable && scale_known_r && !eval_busy_r;
      weigh_last_r  <= i_tap_valid && i_tap_last;
      if (!i_tap_above) begin
        weight_r <= '0;
      end else if (scaled >= 48'(2 ** WEIGHT_W)) begin
        weight_r <= '1;
      end else begin
        weight_r <= WEIGHT_W'(scaled);
      end
      weigh_offset_r <= offset;
      weigh_bin_r    <= BIN_INDEX_W'(offset >> bin_log2);
    end
  end

  // ---------------------------------------------------------------------------
  // Bins, total and moment
  // ---------------------------------------------------------------------------
  // The moment is taken over the offset from the range start, which a window
  // move leaves alone. It is added in two halves on consecutive clocks.
  logic                             sum_valid_r;
  logic                             sum_last_r;
  logic [            PRODUCT_W-1:0] product_r;
  logic [         MOMENT_LOW_W-1:0] moment_low_r;
  logic                             carry_r;
  logic                             high_valid_r;
  logic                             high_last_r;
  logic [MOMENT_W-MOMENT_LOW_W-1:0] moment_high_r;
  logic [           MOMENT_LOW_W:0] low_sum;

  assign low_sum  = {1'b0, moment_low_r} + (MOMENT_LOW_W + 1)'(product_r);
  assign moment_r = {moment_high_r, moment_low_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || gather_clear) begin
      for (int bin = 0; bin < BINS; bin++) begin
        bins_r[bin] <= '0;
      end
      total_r       <= '0;
      sum_valid_r   <= 1'b0;
      sum_last_r    <= 1'b0;
      product_r     <= '0;
      moment_low_r  <= '0;
      carry_r       <= 1'b0;
      high_valid_r  <= 1'b0;
      high_last_r   <= 1'b0;
      moment_high_r <= '0;
    end else begin
      sum_valid_r <= weigh_valid_r;
      sum_last_r  <= weigh_valid_r && weigh_last_r;
      if (weigh_valid_r) begin
        bins_r[weigh_bin_r] <= bins_r[weigh_bin_r] + BIN_SUM_W'(weight_r);
        total_r             <= total_r + TOTAL_W'(weight_r);
        product_r           <= weight_r * weigh_offset_r;
      end
      high_valid_r <= sum_valid_r;
      high_last_r  <= sum_last_r;
      if (sum_valid_r) begin
        moment_low_r <= low_sum[MOMENT_LOW_W-1:0];
        carry_r      <= low_sum[MOMENT_LOW_W];
      end
      if (high_valid_r) begin
        moment_high_r <= moment_high_r + (MOMENT_W - MOMENT_LOW_W)'(carry_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gather control
  // ---------------------------------------------------------------------------
  // A centroid waits for the end of the next gathered profile, and the gather
  // restarts after every comparison and every reading move. Until the first
  // comparison after the anchor is set, the loops are still settling, so
  // window jumps keep the gather and the waiting centroid, rule moves restart
  // the gather only once their sum leaves +-MOVE_LIMIT thirds, and 2^(n-2)
  // profiles suffice. After it, a jump or a rule move marks a new channel, so
  // every rule move and every jump restart the gather, a jump also drops the
  // waiting centroid, and 2^(n-1) profiles are needed. The profile end waits
  // two clocks for the sum of its own anchor decision.
  localparam logic signed [PLACE_W-1:0] MOVE_LIMIT = PLACE_W'(12);

  logic                              profile_end_r;
  logic        [                1:0] close_delay_r;
  logic                              profile_close;
  logic                              pending_r;
  logic                              eval_start;
  logic                              overrun;
  logic                              restart;
  logic                              move_valid_r;
  logic signed [        PLACE_W-1:0] move_step_r;
  logic                              move_sum_valid_r;
  logic signed [        PLACE_W-1:0] move_sum_r;
  logic signed [        PLACE_W-1:0] moved_r;
  logic                              far_move;
  logic                              checked_r;
  logic signed [        PLACE_W-1:0] last_start_r;
  logic signed [        PLACE_W-1:0] start_step;
  logic                              start_jump;
  logic        [PROFILE_COUNT_W-1:0] profile_minimum;

  assign profile_close = close_delay_r[1];
  assign far_move = move_sum_valid_r &&
      (checked_r || (move_sum_r > MOVE_LIMIT) || (move_sum_r < -MOVE_LIMIT));
  assign restart = i_restart || far_move;
  assign start_step = scan_start_r - last_start_r;
  assign start_jump = profile_close && checked_r && ((start_step > MOVE_LIMIT) ||
                                                     (start_step < -MOVE_LIMIT));
  assign profile_minimum = checked_r ? (profile_limit >> 2) : (profile_limit >> 3);
  assign eval_start = profile_close && !far_move && !start_jump && pending_r && (i_log2 != '0) &&
                      !eval_busy_r && (profiles_r >= profile_minimum);
  assign overrun = profile_close && (profiles_r >= profile_limit);
  assign gather_clear = restart || eval_done || overrun || start_jump || (i_log2 == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      profile_end_r    <= 1'b0;
      close_delay_r    <= '0;
      profiles_r       <= '0;
      move_valid_r     <= 1'b0;
      move_step_r      <= '0;
      move_sum_valid_r <= 1'b0;
      move_sum_r       <= '0;
      moved_r          <= '0;
      checked_r        <= 1'b0;
      last_start_r     <= '0;
    end else begin
      profile_end_r <= high_valid_r && high_last_r;
      close_delay_r <= {close_delay_r[0], profile_end_r};
      if (profile_close) begin
        last_start_r <= scan_start_r;
      end
      if (eval_start) begin
        checked_r <= 1'b1;
      end

      // Anchor moves since the gather started
      move_valid_r     <= i_move;
      move_step_r      <= i_move_step;
      move_sum_valid_r <= move_valid_r;
      move_sum_r       <= moved_r + move_step_r;
      if (gather_clear) begin
        moved_r <= '0;
      end else if (move_sum_valid_r) begin
        moved_r <= move_sum_r;
      end

      if (gather_clear) begin
        profiles_r <= '0;
      end else if (profile_close && profiles_r != '1) begin
        profiles_r <= profiles_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pending_r <= 1'b0;
    end else if (i_centroid.valid) begin
      pending_r <= 1'b1;
    end else if (eval_start || start_jump) begin
      pending_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalized operands
  // ---------------------------------------------------------------------------
  // The total is shifted to 15 bits and the moment with it, so that every
  // product below is at most 16 by 16 bits. The centroid is taken into the
  // offset frame modulo Nu, 3c + Nu/2 - 3Ng/2 - a. Its value is read when the
  // comparison starts, because it follows the frame of the latest profile.
  localparam int unsigned PREP_STEPS = 4;
  localparam int unsigned PERIOD_W = 8;

  logic        [PREP_STEPS-1:0] prep_r;
  logic        [           5:0] norm_shift_r;
  logic signed [          15:0] thirds_r;
  logic signed [          15:0] centre_r;
  logic        [     POS_W-1:0] centre_offset_r;
  logic signed [  PERIOD_W-1:0] centre_periods_r;
  logic        [          11:0] margin_r;
  logic        [           6:0] guard_bins_r;
  logic        [    NORM_W-1:0] total_norm_r;
  logic signed [   CROSS_W-1:0] moment_norm_r;
  logic signed [   CROSS_W-1:0] centre_cross_r;
  logic        [   CROSS_W-1:0] margin_cross_r;
  logic signed [   CROSS_W-1:0] period_cross_r;
  logic signed [   CROSS_W-1:0] half_cross_r;
  logic        [           5:0] total_top;

  assign total_top = leading_one(32'(total_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || restart) begin
      prep_r           <= '0;
      norm_shift_r     <= '0;
      thirds_r         <= '0;
      centre_r         <= '0;
      centre_offset_r  <= '0;
      centre_periods_r <= '0;
      margin_r         <= '0;
      guard_bins_r     <= '0;
      total_norm_r     <= '0;
      moment_norm_r    <= '0;
      centre_cross_r   <= '0;
      margin_cross_r   <= '0;
      period_cross_r   <= '0;
      half_cross_r     <= '0;
    end else begin
      prep_r <= {prep_r[PREP_STEPS-2:0], eval_start};
      if (eval_start) begin
        norm_shift_r <= (total_top > 6'(NORM_W - 1)) ? total_top - 6'(NORM_W - 1) : '0;
        thirds_r     <= 16'(i_centroid.value) + (16'(i_centroid.value) <<< 1);
        margin_r     <= (12'(i_margin) + (12'(i_margin) << 1)) << (mode_8k ? 2 : 0);
        guard_bins_r <= 7'((POS_W'(i_mask) + 1'b1 - POS_W'(i_pre << 1)) >> bin_log2);
      end
      if (prep_r[0]) begin
        total_norm_r  <= NORM_W'(total_r >> norm_shift_r);
        moment_norm_r <= CROSS_W'(moment_r >> norm_shift_r);
        centre_r      <= thirds_r + $signed(16'(i_pre));
      end
      if (prep_r[1]) begin
        centre_offset_r <= POS_W'(PLACE_W'(centre_r) - scan_start_r) & i_mask;
        centre_periods_r <= PERIOD_W'((PLACE_W'(centre_r) - scan_start_r) >>> useful_log2);
        period_cross_r  <= CROSS_W'(total_norm_r) << useful_log2;
        half_cross_r    <= CROSS_W'(total_norm_r) << (useful_log2 - 1'b1);
      end
      if (prep_r[2]) begin
        centre_cross_r <= CROSS_W'(total_norm_r * centre_offset_r);
        margin_cross_r <= CROSS_W'(total_norm_r * margin_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate pass
  // ---------------------------------------------------------------------------
  // One bin a clock, and one clock more to close a run that reaches the last
  // bin. Bin 0 gives the anchored reading. A candidate is the first bin of a
  // run of occupied bins that follows an empty one, with power before it,
  // whose run holds the share and whose reading spans no more than the guard.
  // The share is taken over the whole run, because the lobe of a strong path
  // often leaves a weak tap in the bin before its peak. The candidate is sent
  // down the pipeline when its run closes. Its mean offset is (moment + Nu *
  // power before the run) / total. The distance to the centroid is compared
  // times the total and is taken modulo Nu, because the profile places the
  // channel as a whole only modulo P.
  logic                   pass_r;
  logic                   tail_r;
  logic [BIN_INDEX_W-1:0] index_r;
  logic [    TOTAL_W-1:0] before_r;
  logic                   occupied_r;
  logic [BIN_INDEX_W-1:0] last_occupied_r;
  logic                   previous_empty_r;
  logic [  BIN_SUM_W-1:0] bin_now;
  logic [  BIN_SUM_W-1:0] bin_walk;
  logic [            6:0] candidate_span;
  logic                   run_start;
  logic                   run_close;

  assign bin_now        = bins_r[index_r];
  assign bin_walk       = pass_r ? bin_now : '0;
  assign candidate_span = 7'(last_occupied_r) + 7'(BINS) - 7'(index_r);
  assign run_start      = pass_r && previous_empty_r && occupied_r && (bin_now != '0);

  logic                   run_open_r;
  logic                   run_fits_r;
  logic [BIN_INDEX_W-1:0] run_index_r;
  logic [    TOTAL_W-1:0] run_before_r;
  logic [    TOTAL_W-1:0] run_power_r;

  assign run_close = run_open_r && (bin_walk == '0);

  logic                          cand_valid_r;
  logic                          cand_ok_r;
  logic                          cand_anchor_r;
  logic                          cand_last_r;
  logic        [BIN_INDEX_W-1:0] cand_index_r;
  logic        [    TOTAL_W-1:0] cand_before_r;
  logic                          shift_valid_r;
  logic                          shift_ok_r;
  logic                          shift_anchor_r;
  logic                          shift_last_r;
  logic        [BIN_INDEX_W-1:0] shift_index_r;
  logic signed [    CROSS_W-1:0] shift_sum_r;
  logic                          diff_valid_r;
  logic                          diff_ok_r;
  logic                          diff_anchor_r;
  logic                          diff_last_r;
  logic        [BIN_INDEX_W-1:0] diff_index_r;
  logic signed [    CROSS_W-1:0] diff_r;
  logic                          fold_valid_r;
  logic                          fold_ok_r;
  logic                          fold_anchor_r;
  logic                          fold_last_r;
  logic        [BIN_INDEX_W-1:0] fold_index_r;
  logic signed [    CROSS_W-1:0] fold_r;
  logic                          fold_count_r;
  logic signed [            2:0] wrap_count_r;
  logic signed [   PERIOD_W-1:0] dist_shift_r;
  logic signed [   PERIOD_W-1:0] best_shift_r;
  logic                          wrap_valid_r;
  logic                          wrap_ok_r;
  logic                          wrap_anchor_r;
  logic                          wrap_last_r;
  logic        [BIN_INDEX_W-1:0] wrap_index_r;
  logic signed [    CROSS_W-1:0] wrap_r;
  logic                          dist_valid_r;
  logic                          dist_ok_r;
  logic                          dist_anchor_r;
  logic                          dist_last_r;
  logic        [BIN_INDEX_W-1:0] dist_index_r;
  logic        [    CROSS_W-1:0] dist_r;
  logic                          best_found_r;
  logic        [BIN_INDEX_W-1:0] best_index_r;
  logic        [    CROSS_W-1:0] best_r;
  logic        [    CROSS_W-1:0] anchored_r;
  logic                          pass_end_r;
  logic        [    TOTAL_W-1:0] before_norm;

  assign before_norm = cand_before_r >> norm_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || restart) begin
      pass_r           <= 1'b0;
      tail_r           <= 1'b0;
      index_r          <= '0;
      before_r         <= '0;
      occupied_r       <= 1'b0;
      last_occupied_r  <= '0;
      previous_empty_r <= 1'b0;
      run_open_r       <= 1'b0;
      run_fits_r       <= 1'b0;
      run_index_r      <= '0;
      run_before_r     <= '0;
      run_power_r      <= '0;
      cand_valid_r     <= 1'b0;
      cand_ok_r        <= 1'b0;
      cand_anchor_r    <= 1'b0;
      cand_last_r      <= 1'b0;
      cand_index_r     <= '0;
      cand_before_r    <= '0;
      shift_valid_r    <= 1'b0;
      shift_ok_r       <= 1'b0;
      shift_anchor_r   <= 1'b0;
      shift_last_r     <= 1'b0;
      shift_index_r    <= '0;
      shift_sum_r      <= '0;
      diff_valid_r     <= 1'b0;
      diff_ok_r        <= 1'b0;
      diff_anchor_r    <= 1'b0;
      diff_last_r      <= 1'b0;
      diff_index_r     <= '0;
      diff_r           <= '0;
      fold_valid_r     <= 1'b0;
      fold_ok_r        <= 1'b0;
      fold_anchor_r    <= 1'b0;
      fold_last_r      <= 1'b0;
      fold_index_r     <= '0;
      fold_r           <= '0;
      fold_count_r     <= 1'b0;
      wrap_count_r     <= '0;
      dist_shift_r     <= '0;
      best_shift_r     <= '0;
      wrap_valid_r     <= 1'b0;
      wrap_ok_r        <= 1'b0;
      wrap_anchor_r    <= 1'b0;
      wrap_last_r      <= 1'b0;
      wrap_index_r     <= '0;
      wrap_r           <= '0;
      dist_valid_r     <= 1'b0;
      dist_ok_r        <= 1'b0;
      dist_anchor_r    <= 1'b0;
      dist_last_r      <= 1'b0;
      dist_index_r     <= '0;
      dist_r           <= '0;
      best_found_r     <= 1'b0;
      best_index_r     <= '0;
      best_r           <= '0;
      anchored_r       <= '0;
      pass_end_r       <= 1'b0;
    end else begin
      // Bin walk
      tail_r <= pass_r && (index_r == BIN_INDEX_W'(BINS - 1));
      if (prep_r[PREP_STEPS-1]) begin
        pass_r           <= 1'b1;
        index_r          <= '0;
        before_r         <= '0;
        occupied_r       <= 1'b0;
        previous_empty_r <= 1'b0;
        run_open_r       <= 1'b0;
        best_found_r     <= 1'b0;
      end else if (pass_r) begin
        index_r          <= index_r + 1'b1;
        before_r         <= before_r + TOTAL_W'(bin_now);
        previous_empty_r <= bin_now == '0;
        if (bin_now != '0) begin
          occupied_r      <= 1'b1;
          last_occupied_r <= index_r;
        end
        if (index_r == BIN_INDEX_W'(BINS - 1)) begin
          pass_r <= 1'b0;
        end
      end

      // Runs of occupied bins
      if (run_start) begin
        run_open_r   <= 1'b1;
        run_fits_r   <= candidate_span <= guard_bins_r + 1'b1;
        run_index_r  <= index_r;
        run_before_r <= before_r;
        run_power_r  <= TOTAL_W'(bin_now);
      end else if (run_close) begin
        run_open_r <= 1'b0;
      end else if (run_open_r) begin
        run_power_r <= run_power_r + TOTAL_W'(bin_walk);
      end

      // Anchored reading at bin 0, candidates as their runs close
      cand_valid_r <= (pass_r && index_r == '0) || run_close;
      cand_anchor_r <= pass_r && index_r == '0;
      cand_last_r <= tail_r;
      cand_ok_r <= run_close && run_fits_r &&
          ((TOTAL_W + SHARE_LOG2)'(run_power_r) << SHARE_LOG2 >= (TOTAL_W + SHARE_LOG2)'(total_r));
      cand_index_r <= run_close ? run_index_r : '0;
      cand_before_r <= run_close ? run_before_r : '0;

      // Mean offset against the centroid, both times the total
      shift_valid_r <= cand_valid_r;
      shift_ok_r <= cand_ok_r;
      shift_anchor_r <= cand_anchor_r;
      shift_last_r <= cand_last_r;
      shift_index_r <= cand_index_r;
      shift_sum_r <= moment_norm_r + (CROSS_W'(before_norm) << useful_log2);
      diff_valid_r <= shift_valid_r;
      diff_ok_r <= shift_ok_r;
      diff_anchor_r <= shift_anchor_r;
      diff_last_r <= shift_last_r;
      diff_index_r <= shift_index_r;
      diff_r <= shift_sum_r - centre_cross_r;

      // Modulo Nu, from (-Nu, 2Nu) into [-Nu/2, Nu/2)
      fold_valid_r <= diff_valid_r;
      fold_ok_r <= diff_ok_r;
      fold_anchor_r <= diff_anchor_r;
      fold_last_r <= diff_last_r;
      fold_index_r <= diff_index_r;
      fold_r <= (diff_r >= half_cross_r) ? diff_r - period_cross_r : diff_r;
      fold_count_r <= diff_r >= half_cross_r;
      wrap_valid_r <= fold_valid_r;
      wrap_ok_r <= fold_ok_r;
      wrap_anchor_r <= fold_anchor_r;
      wrap_last_r <= fold_last_r;
      wrap_index_r <= fold_index_r;
      if (fold_r >= half_cross_r) begin
        wrap_r       <= fold_r - period_cross_r;
        wrap_count_r <= $signed({2'b00, fold_count_r}) + 3'sd1;
      end else if (fold_r < -half_cross_r) begin
        wrap_r       <= fold_r + period_cross_r;
        wrap_count_r <= $signed({2'b00, fold_count_r}) - 3'sd1;
      end else begin
        wrap_r       <= fold_r;
        wrap_count_r <= $signed({2'b00, fold_count_r});
      end
      dist_valid_r  <= wrap_valid_r;
      dist_ok_r     <= wrap_ok_r;
      dist_anchor_r <= wrap_anchor_r;
      dist_last_r   <= wrap_last_r;
      dist_index_r  <= wrap_index_r;
      dist_r        <= wrap_r[CROSS_W-1] ? CROSS_W'(-wrap_r) : CROSS_W'(wrap_r);
      dist_shift_r  <= centre_periods_r - PERIOD_W'(wrap_count_r);

      // Anchored reading and nearest candidate
      if (dist_valid_r && dist_anchor_r) begin
        anchored_r <= (dist_shift_r == '0) ? dist_r : '1;
      end
      if (dist_valid_r && (dist_ok_r || (dist_anchor_r && dist_shift_r != '0)) &&
          (!best_found_r || dist_r < best_r)) begin
        best_found_r <= 1'b1;
        best_index_r <= dist_index_r;
        best_r       <= dist_r;
        best_shift_r <= dist_shift_r;
      end
      pass_end_r <= dist_last_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  // The range moves so that the chosen path lies just inside its pre-range,
  // where the Earlier rule of the anchor then takes its first tap.
  logic [CROSS_W:0] best_margin;
  logic             wins;

  assign best_margin = {1'b0, best_r} + {1'b0, margin_cross_r};
  assign wins        = best_found_r && (best_margin < {1'b0, anchored_r});
  assign eval_done   = pass_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || restart) begin
      eval_busy_r <= 1'b0;
    end else if (eval_start) begin
      eval_busy_r <= 1'b1;
    end else if (pass_end_r) begin
      eval_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_move             <= 1'b0;
      o_offset           <= '0;
      o_reading.valid    <= 1'b0;
      o_reading.moves    <= '0;
      o_reading.centroid <= '0;
    end else begin
      o_move <= pass_end_r && wins && !restart;
      o_offset <= ((best_index_r == '0) ? '0 : $signed(
          PLACE_W'(32'(best_index_r) + 1) << bin_log2
      ) - $signed(
          PLACE_W'(i_pre)
      )) + (PLACE_W'(best_shift_r) <<< useful_log2);
      if (i_centroid.valid) begin
        o_reading.valid    <= 1'b1;
        o_reading.centroid <= i_centroid.value;
      end
      if (pass_end_r && wins && !restart && o_reading.moves != '1) begin
        o_reading.moves <= o_reading.moves + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_no_taps_in_pass;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) eval_busy_r && i_enable |-> !i_tap_valid;
  endproperty
  a_no_taps_in_pass :
  assert property (p_no_taps_in_pass)
  else $error("cdm_trk_read: profile taps during a candidate pass");

  property p_legal_log2;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) eval_start |-> i_log2 <= 4'd8;
  endproperty
  a_legal_log2 :
  assert property (p_legal_log2)
  else $error("cdm_trk_read: gather length beyond 2^8 profiles");

  property p_wrapped;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) dist_valid_r |-> dist_r <= CROSS_W'(half_cross_r);
  endproperty
  a_wrapped :
  assert property (p_wrapped)
  else $error("cdm_trk_read: distance not folded into half a period");
`endif

endmodule
