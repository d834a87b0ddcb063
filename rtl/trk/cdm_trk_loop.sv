// =============================================================================
// cdm_trk_loop.sv : PI loop filter with lock detector
// =============================================================================

module cdm_trk_loop
  import cdm_pkg::*;
  import cdm_trk_pkg::*;
#(
    parameter int unsigned ERROR_W  = 20,
    parameter int unsigned OUT_W    = 24,
    parameter int unsigned DEADBAND = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_hold,
    input  logic                      i_reacquire,
    input  loop_cfg_t                 i_cfg,
    input  det_cfg_t                  i_det,
    input  logic                      i_valid,
    input  logic signed [ERROR_W-1:0] i_error,
    input  logic signed [ERROR_W-1:0] i_detect,
    input  logic signed [ERROR_W-1:0] i_error_acc,
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_out,
    output logic signed [       31:0] o_error,
    output logic signed [       31:0] o_integ,
    output logic                      o_lock,
    output logic                      o_reacquiring
);

  localparam int unsigned ACC_W = 32;
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned FILTER_W = ERROR_W + 1;
  localparam logic [GAIN_SHIFT_W-1:0] GAIN_OFF = '1;
  localparam logic signed [ACC_W:0] ACC_MAX = (ACC_W + 1)'(2 ** (ACC_W - 1) - 1);
  localparam logic signed [ACC_W:0] ACC_MIN = -ACC_MAX;
  localparam logic signed [ACC_W:0] RAMP_MAX = (ACC_W + 1)'(2 ** (ACC_W - 2) - 1);
  localparam logic signed [ACC_W:0] RAMP_MIN = -RAMP_MAX;
  localparam int unsigned RAMP_WAIT = 3;
  localparam int unsigned RAMP_WAIT_W = $clog2(RAMP_WAIT + 1);
  localparam int unsigned ACQ_FILTER_SHIFT = 2;
  localparam int unsigned SETTLE_W = 2 ** DET_SHIFT_W + 1;
  localparam int unsigned REACQUIRE_SETTLE = 7;
  localparam int unsigned BUSY_W = LOOP_COUNT_W + 1;

  function automatic logic signed [ACC_W-1:0] clamp(input logic signed [ACC_W:0] value);
    if (value > ACC_MAX) return ACC_W'(ACC_MAX);
    if (value < ACC_MIN) return ACC_W'(ACC_MIN);
    return ACC_W'(value);
  endfunction

  function automatic logic signed [ACC_W-1:0] ramp_clamp(input logic signed [ACC_W:0] value);
    if (value > RAMP_MAX) return ACC_W'(RAMP_MAX);
    if (value < RAMP_MIN) return ACC_W'(RAMP_MIN);
    return ACC_W'(value);
  endfunction

  function automatic logic signed [ACC_W-1:0] scaled(input logic signed [ERROR_W-1:0] error,
                                                     input logic [GAIN_SHIFT_W-1:0] shift);
    logic signed [ACC_W-1:0] wide;
    wide = ACC_W'(error) <<< FRAC_W;
    if (shift == GAIN_OFF) return '0;
    return wide >>> shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Gain set and terms
  // ---------------------------------------------------------------------------
  det_state_e                     state_r;
  logic                           track;
  logic        [LOOP_COUNT_W-1:0] reacquire_r;
  logic        [      BUSY_W-1:0] busy_r;
  logic                           track_gains;
  logic                           use_acc;
  logic                           detect_acc;
  logic signed [     ERROR_W-1:0] error_in;
  logic signed [     ERROR_W-1:0] detect_in;
  logic        [GAIN_SHIFT_W-1:0] kp;
  logic        [GAIN_SHIFT_W-1:0] ki;
  logic        [GAIN_SHIFT_W-1:0] kr;
  logic        [ RAMP_WAIT_W-1:0] wait_r;
  logic                           ramp_live;
  logic                           term_valid_r;
  logic signed [       ACC_W-1:0] prop_r;
  logic signed [       ACC_W-1:0] step_r;
  logic signed [       ACC_W-1:0] ramp_step_r;
  logic signed [     ERROR_W-1:0] error_r;
  logic signed [     ERROR_W-1:0] detect_r;
  logic signed [     ERROR_W-1:0] error_acc_r;

  logic signed [     ERROR_W-1:0] drive;
  logic                           lock_fall;

  // The tracking set runs from the hand-over on, through the settling
  // updates, and takes the accumulated error unless acc_log2 is 0.
  assign track = state_r != DET_ACQUIRE;
  assign track_gains = track && (reacquire_r == '0);
  assign use_acc = track_gains && (i_det.acc_log2 != '0);
  assign detect_acc = track && (i_det.acc_log2 != '0);
  assign error_in = use_acc ? i_error_acc : i_error;
  assign detect_in = detect_acc ? i_error_acc : i_detect;

  assign kp = track_gains ? i_cfg.trk_kp : i_cfg.acq_kp;
  assign ki = track_gains ? i_cfg.trk_ki : i_cfg.acq_ki;
  assign kr = track ? i_cfg.trk_kr : i_cfg.acq_kr;

  // A re-acquisition clears the ramp accumulator and takes lock_count
  // updates on the acquisition kp and ki, because the word and the ramp have
  // followed errors of windows placed on a wrong reading, and the tracking
  // gains would take many tens of symbols to remove them. The ramp gain, lock
  // bit and detector are left alone, so a held lock stays up and the ramp
  // does not take up the wander of a fading channel.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      reacquire_r <= '0;
    end else if (i_reacquire) begin
      reacquire_r <= i_cfg.lock_count;
    end else if (i_valid && reacquire_r != '0) begin
      reacquire_r <= reacquire_r - 1'b1;
    end
  end

  // The re-acquisition is reported until REACQUIRE_SETTLE updates after the
  // last one on the acquisition gains. One takes the word to a window, and six
  // take that window through the delay and pilot history of the channel
  // estimator, whose estimates of earlier symbols hold the old residual.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r <= '0;
    end else if (i_reacquire) begin
      busy_r <= BUSY_W'(i_cfg.lock_count) + BUSY_W'(REACQUIRE_SETTLE);
    end else if (i_valid && busy_r != '0) begin
      busy_r <= busy_r - 1'b1;
    end
  end

  assign o_reacquiring = busy_r != '0;

  // The ramp term skips the first RAMP_WAIT updates after a clear or a fall
  // of lock. Their errors come from windows that the loop's output has not
  // reached in full, so a frequency step, left by acquisition or the cause
  // of the fall, would read as a ramp.
  assign ramp_live = wait_r == RAMP_WAIT_W'(RAMP_WAIT);

  // Errors inside the dead band drive no term, so a loop that sits between
  // two output steps holds still. The lock detector sees every error.
  assign drive = ((error_in < $signed(
      ERROR_W'(DEADBAND)
  )) && (error_in > -$signed(
      ERROR_W'(DEADBAND)
  ))) ? '0 : error_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_r       <= '0;
      term_valid_r <= 1'b0;
      prop_r       <= '0;
      step_r       <= '0;
      ramp_step_r  <= '0;
      error_r      <= '0;
      detect_r     <= '0;
      error_acc_r  <= '0;
    end else begin
      term_valid_r <= i_valid;
      if (i_valid) begin
        prop_r      <= scaled(drive, kp);
        step_r      <= scaled(drive, ki);
        ramp_step_r <= ramp_live ? scaled(drive, kr) : '0;
        error_r     <= error_in;
        detect_r    <= detect_in;
        error_acc_r <= i_error_acc;
        if (!ramp_live) begin
          wait_r <= wait_r + 1'b1;
        end
      end else if (lock_fall) begin
        wait_r <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ramp, integrator and output
  // ---------------------------------------------------------------------------
  // Each add has a stage of its own and its saturation the next one. The
  // ramp saturates at 2^30 - 1 either way, so its sum with the integral step
  // fits 32 bits without one.
  logic                    ramp_add_valid_r;
  logic signed [  ACC_W:0] ramp_sum_r;
  logic                    ramp_valid_r;
  logic signed [ACC_W-1:0] ramp_r;
  logic                    push_valid_r;
  logic signed [ACC_W-1:0] push_r;
  logic                    add_valid_r;
  logic signed [  ACC_W:0] integ_sum_r;
  logic                    integ_valid_r;
  logic signed [ACC_W-1:0] integ_r;
  logic signed [ACC_W-1:0] step_hold_r;
  logic signed [ACC_W-1:0] prop_hold_r;
  logic                    sum_valid_r;
  logic signed [  ACC_W:0] sum_r;
  logic                    handover;
  logic                    ramp_busy;
  logic                    ramp_clear;
  logic                    ramp_clear_r;
  logic                    load_go_r;
  logic                    load_r;
  logic signed [  ACC_W:0] load_sum_r;
  logic signed [ACC_W-1:0] mean_r;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ACC_W-1:0] out_wide;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ramp_add_valid_r <= 1'b0;
      ramp_sum_r       <= '0;
      ramp_clear_r     <= 1'b0;
      ramp_valid_r     <= 1'b0;
      ramp_r           <= '0;
      push_valid_r     <= 1'b0;
      push_r           <= '0;
      add_valid_r      <= 1'b0;
      integ_sum_r      <= '0;
      integ_valid_r    <= 1'b0;
      integ_r          <= '0;
      step_hold_r      <= '0;
      prop_hold_r      <= '0;
      sum_valid_r      <= 1'b0;
      sum_r            <= '0;
      o_valid          <= 1'b0;
      o_out            <= '0;
    end else begin
      ramp_add_valid_r <= term_valid_r;
      ramp_clear_r     <= (i_reacquire || ramp_clear_r) && ramp_busy;
      ramp_valid_r     <= ramp_add_valid_r;
      push_valid_r     <= ramp_valid_r;
      add_valid_r      <= push_valid_r;
      integ_valid_r    <= add_valid_r;
      sum_valid_r      <= integ_valid_r;
      o_valid          <= sum_valid_r;
      if (term_valid_r) begin
        ramp_sum_r  <= (ACC_W + 1)'(ramp_r) + (ACC_W + 1)'(ramp_step_r);
        step_hold_r <= step_r;
        prop_hold_r <= prop_r;
      end
      // The hand-over clears the ramp accumulator, because under Doppler the
      // acquisition gains fill it with the rate of the wander, and a tracking
      // set without a ramp term would keep that rate for good.
      if (ramp_add_valid_r) begin
        ramp_r <= ramp_clamp(ramp_sum_r);
      end else if (load_go_r || ramp_clear) begin
        ramp_r <= '0;
      end
      if (ramp_valid_r) begin
        push_r <= step_hold_r + ramp_r;
      end
      if (push_valid_r) begin
        integ_sum_r <= (ACC_W + 1)'(integ_r) + (ACC_W + 1)'(push_r);
      end
      if (load_go_r) begin
        prop_hold_r <= '0;
      end
      if (add_valid_r) begin
        integ_r <= load_r ? clamp(load_sum_r) : clamp(integ_sum_r);
      end
      if (integ_valid_r) begin
        sum_r <= (ACC_W + 1)'(integ_r) + (ACC_W + 1)'(prop_hold_r);
      end
      if (sum_valid_r) begin
        o_out <= OUT_W'(out_wide);
      end
    end
  end

  // A clear waits for an update whose ramp sum is already under way
  assign ramp_busy  = i_valid || term_valid_r || ramp_add_valid_r;
  assign ramp_clear = (i_reacquire || ramp_clear_r) && !ramp_busy;

  // The sum is at most 2^23 output LSB, so a 24-bit output never wraps.
  assign out_wide   = clamp(sum_r) >>> FRAC_W;

  // ---------------------------------------------------------------------------
  // Hand-over
  // ---------------------------------------------------------------------------
  // The integrator is replaced by its mean over the accumulation window plus
  // the accumulated error, so the tracking set starts from the mean frequency
  // and not from a word that followed the channel. The load lands in the
  // integrator stage of the update that made the decision, and that update
  // drops its proportional term, which came from the per-symbol error.
  logic signed [ACC_W:0] mean_diff_r;
  logic                  mean_go_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      load_go_r   <= 1'b0;
      load_r      <= 1'b0;
      load_sum_r  <= '0;
      mean_go_r   <= 1'b0;
      mean_diff_r <= '0;
      mean_r      <= '0;
    end else begin
      load_go_r <= handover;
      load_r    <= load_go_r;
      if (load_go_r) begin
        load_sum_r <= (ACC_W + 1)'(mean_r) + ((ACC_W + 1)'(error_acc_r) <<< FRAC_W);
      end
      mean_go_r <= integ_valid_r;
      if (integ_valid_r) begin
        mean_diff_r <= (ACC_W + 1)'(integ_r) - (ACC_W + 1)'(mean_r);
      end
      if (mean_go_r) begin
        mean_r <= ACC_W'((ACC_W + 1)'(mean_r) + (mean_diff_r >>> i_det.acc_log2));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lock detector
  // ---------------------------------------------------------------------------
  logic                           filter_valid_r;
  logic signed [    FILTER_W-1:0] filter_r;
  logic signed [    FILTER_W-1:0] filter_diff_r;
  logic                           diff_valid_r;
  logic        [    FILTER_W-1:0] magnitude;
  logic                           under;
  logic        [LOOP_COUNT_W-1:0] count_r;
  logic        [  LOOP_COUNT_W:0] count_next;
  logic signed [    FILTER_W-1:0] filter_step;
  logic        [    SETTLE_W-1:0] settle_r;
  logic        [    SETTLE_W-1:0] settle_next;
  logic        [    SETTLE_W-1:0] settle_length;

  // The short filter decides lock and the long one holds it, so Doppler and
  // phase noise average out without delaying the first lock.
  assign filter_step = track ? (filter_diff_r >>> i_det.window_log2) :
      (filter_diff_r >>> ACQ_FILTER_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      diff_valid_r   <= 1'b0;
      filter_diff_r  <= '0;
      filter_valid_r <= 1'b0;
      filter_r       <= '0;
    end else begin
      diff_valid_r   <= term_valid_r;
      filter_valid_r <= diff_valid_r;
      if (term_valid_r) begin
        filter_diff_r <= FILTER_W'(detect_r) - filter_r;
      end
      // The hand-over starts the locked filter from the accumulated error, so
      // a residual that is already there keeps the first lock back.
      if (diff_valid_r) begin
        filter_r <= filter_r + filter_step;
      end else if (handover) begin
        filter_r <= FILTER_W'(error_acc_r);
      end
    end
  end

  assign magnitude = filter_r[FILTER_W-1] ? FILTER_W'(-filter_r) : FILTER_W'(filter_r);
  assign under = magnitude <= FILTER_W'(i_cfg.lock_thr);
  assign count_next = (LOOP_COUNT_W + 1)'(count_r) + 1'b1;
  assign settle_next = settle_r + 1'b1;
  assign settle_length = SETTLE_W'(2) << i_det.acc_log2;
  assign lock_fall = filter_valid_r && track && !under && !i_hold;
  assign handover      = filter_valid_r && !i_hold && (state_r == DET_ACQUIRE) && under &&
                         (count_next >= (LOOP_COUNT_W + 1)'(i_cfg.lock_count)) &&
                         (i_det.acc_log2 != '0);

  // Lock needs lock_count updates in a row under the threshold and falls at
  // the first one above it. With accumulation on, the hand-over to the
  // tracking set comes first, and lock waits 2^(a+1) more updates for the
  // word and the sums to settle on the loaded integrator. A hold clears it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_hold) begin
      state_r  <= DET_ACQUIRE;
      count_r  <= '0;
      settle_r <= '0;
    end else if (filter_valid_r) begin
      unique case (state_r)
        DET_ACQUIRE: begin
          settle_r <= '0;
          if (!under) begin
            count_r <= '0;
          end else if (count_next >= (LOOP_COUNT_W + 1)'(i_cfg.lock_count)) begin
            count_r <= '0;
            state_r <= (i_det.acc_log2 == '0) ? DET_LOCKED : DET_SETTLE;
          end else begin
            count_r <= LOOP_COUNT_W'(count_next);
          end
        end
        DET_SETTLE: begin
          count_r <= '0;
          if (!under) begin
            state_r <= DET_ACQUIRE;
          end else if (settle_next >= settle_length) begin
            state_r <= DET_LOCKED;
          end else begin
            settle_r <= settle_next;
          end
        end
        default: begin
          count_r  <= '0;
          settle_r <= '0;
          if (!under) begin
            state_r <= DET_ACQUIRE;
          end
        end
      endcase
    end
  end

  assign o_lock  = state_r == DET_LOCKED;
  assign o_error = 32'(error_r);
  assign o_integ = integ_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_update_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_valid |=> !i_valid [* 8];
  endproperty
  a_update_spacing :
  assert property (p_update_spacing)
  else $error("cdm_trk_loop: errors closer than the filter pipeline");

  property p_load_in_integrator_stage;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) load_r |-> add_valid_r;
  endproperty
  a_load_in_integrator_stage :
  assert property (p_load_in_integrator_stage)
  else $error("cdm_trk_loop: hand-over load missed the integrator stage");

  property p_reacquire_counts_updates;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) !i_reacquire && !i_valid |=> $stable(
        reacquire_r
    );
  endproperty
  a_reacquire_counts_updates :
  assert property (p_reacquire_counts_updates)
  else $error("cdm_trk_loop: acquisition gains after a reading move changed without an update");

  property p_reacquiring_covers_gains;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) (reacquire_r != '0) |-> o_reacquiring;
  endproperty
  a_reacquiring_covers_gains :
  assert property (p_reacquiring_covers_gains)
  else $error("cdm_trk_loop: acquisition gains after a reading move without the report");

  property p_handover_settles;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear || i_hold) handover |=> state_r == DET_SETTLE;
  endproperty
  a_handover_settles :
  assert property (p_handover_settles)
  else $error("cdm_trk_loop: hand-over without the settling updates");
`endif

endmodule
