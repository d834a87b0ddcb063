// =============================================================================
// cdm_acq_hyp.sv : per-hypothesis peaks, leading edges and decision
// =============================================================================

module cdm_acq_hyp
  import cdm_pkg::*;
  import cdm_acq_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_valid,
    input  logic        [     HYP_W-1:0] i_hyp,
    input  logic signed [  METRIC_W-1:0] i_metric,
    input  logic signed [   GAMMA_W-1:0] i_gamma_re,
    input  logic signed [   GAMMA_W-1:0] i_gamma_im,
    input  logic        [BB_COUNT_W-1:0] i_count,
    input  mode_e                        i_mode,
    input  guard_e                       i_guard,
    input  logic                         i_auto_mode,
    input  logic        [           7:0] i_acq_edge_frac,
    input  logic        [           3:0] i_acq_confirm,
    input  logic        [           7:0] i_acq_margin,
    input  logic        [           3:0] i_acq_avg_log2,
    output logic                         o_angle_req,
    input  logic                         i_angle_grant,
    output logic signed [   GAMMA_W-1:0] o_phasor_re,
    output logic signed [   GAMMA_W-1:0] o_phasor_im,
    input  logic                         i_angle_valid,
    input  logic signed [   ANGLE_W-1:0] i_angle,
    output logic                         o_timing_valid,
    output logic        [BB_COUNT_W-1:0] o_timing_count,
    output mode_e                        o_timing_mode,
    output guard_e                       o_timing_guard,
    output logic signed [NCO_WORD_W-1:0] o_frac_word,
    output logic                         o_found,
    output logic                         o_mode_change
);

  localparam int unsigned CONFIRM_W = 4;
  localparam int unsigned ACC_W = GAMMA_W + 2;

  // ---------------------------------------------------------------------------
  // Register-derived levels
  // ---------------------------------------------------------------------------
  // The levels are log2 ratios in the metric format, negative or zero for
  // fractions up to one. The detector re-arms only after the metric has
  // fallen a further factor of two below the edge threshold.
  logic signed [METRIC_W-1:0] edge_level_r;
  logic signed [METRIC_W-1:0] rearm_level_r;
  logic signed [METRIC_W-1:0] margin_level_r;

  always_ff @(posedge i_clk) begin
    edge_level_r   <= METRIC_W'(log2_field(i_acq_edge_frac)) - METRIC_W'(8 << LOG_FRAC_W);
    rearm_level_r  <= METRIC_W'(log2_field(i_acq_edge_frac)) - METRIC_W'(9 << LOG_FRAC_W);
    margin_level_r <= METRIC_W'(log2_field(i_acq_margin)) - METRIC_W'(4 << LOG_FRAC_W);
  end

  // ---------------------------------------------------------------------------
  // Hypothesis state
  // ---------------------------------------------------------------------------
  logic        [     POS_W-1:0] pos_r        [HYP_N];
  logic                         armed_r      [HYP_N];
  logic                         cross_seen_r [HYP_N];
  logic        [     POS_W-1:0] cross_pos_r  [HYP_N];
  logic        [BB_COUNT_W-1:0] cross_count_r[HYP_N];
  logic signed [  METRIC_W-1:0] threshold_r  [HYP_N];
  logic signed [  METRIC_W-1:0] rearm_r      [HYP_N];
  logic signed [  METRIC_W-1:0] reference_r  [HYP_N];
  logic signed [  METRIC_W-1:0] run_peak_r   [HYP_N];
  logic        [     POS_W-1:0] run_edge_r   [HYP_N];
  logic        [BB_COUNT_W-1:0] run_count_r  [HYP_N];
  logic signed [   GAMMA_W-1:0] run_re_r     [HYP_N];
  logic signed [   GAMMA_W-1:0] run_im_r     [HYP_N];
  logic                         pub_valid_r  [HYP_N];
  logic signed [  METRIC_W-1:0] pub_peak_r   [HYP_N];
  logic        [     POS_W-1:0] pub_edge_r   [HYP_N];
  logic        [BB_COUNT_W-1:0] pub_count_r  [HYP_N];
  logic signed [   GAMMA_W-1:0] pub_re_r     [HYP_N];
  logic signed [   GAMMA_W-1:0] pub_im_r     [HYP_N];
  logic        [ CONFIRM_W-1:0] confirm_r    [HYP_N];

  // ---------------------------------------------------------------------------
  // Edge and peak update
  // ---------------------------------------------------------------------------
  // The edge detector runs across period boundaries, so the crossing that
  // starts a plateau is kept even when the position counter wraps inside it.
  logic        [     POS_W-1:0] pos;
  logic                         period_end;
  logic                         above;
  logic                         crossing;
  logic                         rearm;
  logic                         new_peak;
  logic        [     POS_W-1:0] edge_pos;
  logic        [BB_COUNT_W-1:0] edge_count;

  assign pos        = pos_r[i_hyp];
  assign period_end = pos == period_length(i_hyp) - 1'b1;
  assign above      = i_metric >= threshold_r[i_hyp];
  assign rearm      = i_metric < rearm_r[i_hyp];
  assign crossing   = above && armed_r[i_hyp];
  assign new_peak   = i_metric > run_peak_r[i_hyp];

  always_comb begin
    if (crossing || !above || !cross_seen_r[i_hyp]) begin
      edge_pos   = pos;
      edge_count = i_count;
    end else begin
      edge_pos   = cross_pos_r[i_hyp];
      edge_count = cross_count_r[i_hyp];
    end
  end

  // Period result, registered for the publish stages
  logic                         close_r;
  logic        [     HYP_W-1:0] close_hyp_r;
  logic signed [  METRIC_W-1:0] close_peak_r;
  logic        [     POS_W-1:0] close_edge_r;
  logic        [BB_COUNT_W-1:0] close_count_r;
  logic signed [   GAMMA_W-1:0] close_re_r;
  logic signed [   GAMMA_W-1:0] close_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int hyp = 0; hyp < HYP_N; hyp++) begin
        pos_r[hyp]         <= '0;
        armed_r[hyp]       <= 1'b1;
        cross_seen_r[hyp]  <= 1'b0;
        cross_pos_r[hyp]   <= '0;
        cross_count_r[hyp] <= '0;
        run_peak_r[hyp]    <= METRIC_MIN;
        run_edge_r[hyp]    <= '0;
        run_count_r[hyp]   <= '0;
        run_re_r[hyp]      <= '0;
        run_im_r[hyp]      <= '0;
      end
      close_r <= 1'b0;
    end else begin
      close_r <= i_valid && period_end;
      if (i_valid) begin
        pos_r[i_hyp] <= period_end ? '0 : pos + 1'b1;

        if (crossing) begin
          armed_r[i_hyp]       <= 1'b0;
          cross_seen_r[i_hyp]  <= 1'b1;
          cross_pos_r[i_hyp]   <= pos;
          cross_count_r[i_hyp] <= i_count;
        end else if (rearm) begin
          armed_r[i_hyp] <= 1'b1;
        end

        if (period_end) begin
          run_peak_r[i_hyp] <= METRIC_MIN;
        end else if (new_peak) begin
          run_peak_r[i_hyp]  <= i_metric;
          run_edge_r[i_hyp]  <= edge_pos;
          run_count_r[i_hyp] <= edge_count;
          run_re_r[i_hyp]    <= i_gamma_re;
          run_im_r[i_hyp]    <= i_gamma_im;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    close_hyp_r   <= i_hyp;
    close_peak_r  <= new_peak ? i_metric : run_peak_r[i_hyp];
    close_edge_r  <= new_peak ? edge_pos : run_edge_r[i_hyp];
    close_count_r <= new_peak ? edge_count : run_count_r[i_hyp];
    close_re_r    <= new_peak ? i_gamma_re : run_re_r[i_hyp];
    close_im_r    <= new_peak ? i_gamma_im : run_im_r[i_hyp];
  end

  // ---------------------------------------------------------------------------
  // Publish
  // ---------------------------------------------------------------------------
  // The threshold follows the mean of the recent peaks, because the peak of
  // one period sits high on a noisy plateau. Edges are consistent when they
  // recur within Nu/64 samples, measured around the period.
  logic                       level_r;
  logic        [   HYP_W-1:0] level_hyp_r;
  logic                       level_seen_r;
  logic signed [     POS_W:0] edge_step_r;
  logic signed [METRIC_W-1:0] reference;
  logic signed [     POS_W:0] tolerance;
  logic signed [     POS_W:0] far_tolerance;
  logic                       consistent;
  logic                       period_done_r;
  logic        [   HYP_W-1:0] period_hyp_r;

  always_comb begin
    if (!pub_valid_r[close_hyp_r]) begin
      reference = close_peak_r;
    end else begin
      reference = METRIC_W'(((METRIC_W + 1)'(reference_r[close_hyp_r]) +
                             (METRIC_W + 1)'(close_peak_r)) >>> 1);
    end
  end

  assign tolerance = (POS_W + 1)'(edge_tolerance(level_hyp_r));
  assign far_tolerance = (POS_W + 1)'(period_length(level_hyp_r) - edge_tolerance(level_hyp_r));
  assign consistent    = level_seen_r && (
                         (edge_step_r <= tolerance && edge_step_r >= -tolerance) ||
                         edge_step_r >= far_tolerance || edge_step_r <= -far_tolerance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int hyp = 0; hyp < HYP_N; hyp++) begin
        threshold_r[hyp] <= METRIC_MIN;
        rearm_r[hyp]     <= METRIC_MIN;
        reference_r[hyp] <= METRIC_MIN;
        pub_valid_r[hyp] <= 1'b0;
        pub_peak_r[hyp]  <= METRIC_MIN;
        pub_edge_r[hyp]  <= '0;
        pub_count_r[hyp] <= '0;
        pub_re_r[hyp]    <= '0;
        pub_im_r[hyp]    <= '0;
        confirm_r[hyp]   <= '0;
      end
      level_r       <= 1'b0;
      level_hyp_r   <= '0;
      level_seen_r  <= 1'b0;
      edge_step_r   <= '0;
      period_done_r <= 1'b0;
      period_hyp_r  <= '0;
    end else begin
      level_r       <= close_r;
      period_done_r <= level_r;
      if (close_r) begin
        level_hyp_r <= close_hyp_r;
        level_seen_r <= pub_valid_r[close_hyp_r];
        edge_step_r <= (POS_W + 1)'(close_edge_r) - (POS_W + 1)'(pub_edge_r[close_hyp_r]);
        reference_r[close_hyp_r] <= reference;
        pub_valid_r[close_hyp_r] <= 1'b1;
        pub_peak_r[close_hyp_r] <= close_peak_r;
        pub_edge_r[close_hyp_r] <= close_edge_r;
        pub_count_r[close_hyp_r] <= close_count_r;
        pub_re_r[close_hyp_r] <= close_re_r;
        pub_im_r[close_hyp_r] <= close_im_r;
      end
      if (level_r) begin
        period_hyp_r             <= level_hyp_r;
        threshold_r[level_hyp_r] <= reference_r[level_hyp_r] + edge_level_r;
        rearm_r[level_hyp_r]     <= reference_r[level_hyp_r] + rearm_level_r;
        if (!consistent) begin
          confirm_r[level_hyp_r] <= '0;
        end else if (confirm_r[level_hyp_r] != '1) begin
          confirm_r[level_hyp_r] <= confirm_r[level_hyp_r] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision scan
  // ---------------------------------------------------------------------------
  // After every completed period the eight published results are scanned,
  // one per clock, for the best and second-best confirmed hypotheses.
  logic                       scan_active_r;
  logic        [   HYP_W-1:0] scan_hyp_r;
  logic                       scan_done_r;
  logic                       best_seen_r;
  logic                       second_seen_r;
  logic        [   HYP_W-1:0] best_hyp_r;
  logic signed [METRIC_W-1:0] best_peak_r;
  logic signed [METRIC_W-1:0] second_peak_r;
  logic                       all_valid_r;
  logic                       candidate;
  logic        [   HYP_W-1:0] programmed;
  logic                       auto_winner;
  logic                       manual_winner;
  logic signed [  METRIC_W:0] lead;

  assign candidate  = pub_valid_r[scan_hyp_r] && (confirm_r[scan_hyp_r] >= i_acq_confirm);
  assign programmed = {i_mode, i_guard};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      scan_active_r <= 1'b0;
      scan_hyp_r    <= '0;
      scan_done_r   <= 1'b0;
      best_seen_r   <= 1'b0;
      second_seen_r <= 1'b0;
      best_hyp_r    <= '0;
      best_peak_r   <= METRIC_MIN;
      second_peak_r <= METRIC_MIN;
      all_valid_r   <= 1'b1;
    end else begin
      scan_done_r <= 1'b0;
      if (!scan_active_r) begin
        if (period_done_r) begin
          scan_active_r <= 1'b1;
          scan_hyp_r    <= '0;
          best_seen_r   <= 1'b0;
          second_seen_r <= 1'b0;
          best_peak_r   <= METRIC_MIN;
          second_peak_r <= METRIC_MIN;
          all_valid_r   <= 1'b1;
        end
      end else begin
        scan_hyp_r <= scan_hyp_r + 1'b1;
        if (scan_hyp_r == HYP_W'(HYP_N - 1)) begin
          scan_active_r <= 1'b0;
          scan_done_r   <= 1'b1;
        end
        if (!pub_valid_r[scan_hyp_r]) begin
          all_valid_r <= 1'b0;
        end
        if (candidate) begin
          if (!best_seen_r || pub_peak_r[scan_hyp_r] > best_peak_r) begin
            best_seen_r   <= 1'b1;
            best_hyp_r    <= scan_hyp_r;
            best_peak_r   <= pub_peak_r[scan_hyp_r];
            second_seen_r <= best_seen_r;
            second_peak_r <= best_peak_r;
          end else if (!second_seen_r || pub_peak_r[scan_hyp_r] > second_peak_r) begin
            second_seen_r <= 1'b1;
            second_peak_r <= pub_peak_r[scan_hyp_r];
          end
        end
      end
    end
  end

  assign lead = (METRIC_W + 1)'(best_peak_r) - (METRIC_W + 1)'(second_peak_r);
  assign auto_winner   = best_seen_r && all_valid_r &&
                         (!second_seen_r || lead >= (METRIC_W + 1)'(margin_level_r));
  assign manual_winner = pub_valid_r[programmed] && (confirm_r[programmed] >= i_acq_confirm);

  // ---------------------------------------------------------------------------
  // Decision, phasor average and report
  // ---------------------------------------------------------------------------
  decide_e                      state_r;
  logic        [     HYP_W-1:0] winner_r;
  logic        [          15:0] average_left_r;
  logic signed [     ACC_W-1:0] sum_re_r;
  logic signed [     ACC_W-1:0] sum_im_r;
  logic                         winner_period;
  logic        [BB_COUNT_W-1:0] decided_count_r;
  logic        [BB_COUNT_W-1:0] window_base_r;
  logic        [BB_COUNT_W-1:0] window_start_r;
  logic        [           8:0] rise_share;
  logic        [          20:0] backoff_r;

  assign winner_period = period_done_r && (period_hyp_r == winner_r);

  function automatic logic signed [GAMMA_W-1:0] clamp(input logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(2 ** (GAMMA_W - 1) - 1)) return GAMMA_W'(2 ** (GAMMA_W - 1) - 1);
    if (value < -ACC_W'(2 ** (GAMMA_W - 1) - 1)) return -GAMMA_W'(2 ** (GAMMA_W - 1) - 1);
    return GAMMA_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r         <= DECIDE_SEARCH;
      winner_r        <= '0;
      decided_count_r <= '0;
      average_left_r  <= '0;
      sum_re_r        <= '0;
      sum_im_r        <= '0;
      o_timing_valid  <= 1'b0;
      o_timing_count  <= '0;
      o_timing_mode   <= MODE_2K;
      o_timing_guard  <= GUARD_1_32;
      o_frac_word     <= '0;
      o_found         <= 1'b0;
      o_mode_change   <= 1'b0;
    end else begin
      o_timing_valid <= 1'b0;
      case (state_r)
        DECIDE_SEARCH: begin
          if (scan_done_r && (i_auto_mode ? auto_winner : manual_winner)) begin
            state_r         <= DECIDE_AVERAGE;
            winner_r        <= i_auto_mode ? best_hyp_r : programmed;
            average_left_r  <= 16'(1) << i_acq_avg_log2;
            decided_count_r <= pub_count_r[i_auto_mode?best_hyp_r : programmed];
            sum_re_r        <= '0;
            sum_im_r        <= '0;
          end
        end
        DECIDE_AVERAGE: begin
          if (winner_period) begin
            sum_re_r       <= sum_re_r + (ACC_W'(pub_re_r[winner_r]) >>> i_acq_avg_log2);
            sum_im_r       <= sum_im_r + (ACC_W'(pub_im_r[winner_r]) >>> i_acq_avg_log2);
            average_left_r <= average_left_r - 1'b1;
            if (average_left_r == 16'd1) begin
              state_r <= DECIDE_ANGLE;
            end
          end
        end
        DECIDE_ANGLE: begin
          if (i_angle_grant) begin
            state_r <= DECIDE_WAIT;
          end
        end
        DECIDE_WAIT: begin
          if (i_angle_valid) begin
            state_r        <= DECIDE_DONE;
            o_timing_valid <= 1'b1;
            o_timing_count <= window_start_r;
            o_timing_mode  <= mode_e'(winner_r[2]);
            o_timing_guard <= guard_e'(winner_r[1:0]);
            o_frac_word    <= -NCO_WORD_W'(i_angle);
            o_found        <= 1'b1;
          end
        end
        default: begin
          if (scan_done_r && auto_winner && (best_hyp_r != winner_r)) begin
            o_mode_change <= 1'b1;
          end
        end
      endcase
    end
  end

  // The crossing lies early on the rising slope. It is moved later by half
  // the time a single path needs to rise from the threshold to the peak,
  // (256 - frac) * Ng / 512 samples.
  assign rise_share = 9'd256 - 9'(i_acq_edge_frac);

  always_ff @(posedge i_clk) begin
    backoff_r      <= 21'(rise_share) * 21'(guard_length(winner_r));
    window_base_r  <= decided_count_r - BB_COUNT_W'(useful_length(winner_r) - 1'b1);
    window_start_r <= window_base_r + BB_COUNT_W'(backoff_r >> 9);
  end

  assign o_angle_req = state_r == DECIDE_ANGLE;
  assign o_phasor_re = clamp(sum_re_r);
  assign o_phasor_im = clamp(sum_im_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_position_in_period;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> pos < period_length(
        i_hyp
    );
  endproperty
  a_position_in_period :
  assert property (p_position_in_period)
  else $error("cdm_acq_hyp: position counter outside its period");

  property p_timing_pulse;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_timing_valid |=> !o_timing_valid;
  endproperty
  a_timing_pulse :
  assert property (p_timing_pulse)
  else $error("cdm_acq_hyp: timing report longer than one clock");
`endif

endmodule
