// =============================================================================
// cdm_trk.sv : tracking data path, window, rotator and front-end words
// =============================================================================

module cdm_trk
  import cdm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_bb_valid,
    input  cplx_t                          i_bb_data,
    input  logic                           i_timing_valid,
    input  logic        [  BB_COUNT_W-1:0] i_timing_count,
    input  mode_e                          i_timing_mode,
    input  guard_e                         i_timing_guard,
    input  logic signed [  NCO_WORD_W-1:0] i_frac_word,
    input  logic                           i_int_valid,
    input  logic signed [  NCO_WORD_W-1:0] i_int_word,
    input  const_e                         i_constellation,
    input  rate_e                          i_rate,
    input  logic                           i_bin_valid,
    input  bin_beat_t                      i_bin,
    input  desc_t                          i_bin_desc,
    input  logic                           i_ir_valid,
    input  ir_beat_t                       i_ir,
    input  desc_t                          i_ir_desc,
    input  loop_cfg_t                      i_car_cfg,
    input  loop_cfg_t                      i_sam_cfg,
    input  loop_cfg_t                      i_tim_cfg,
    input  det_cfg_t                       i_car_det,
    input  det_cfg_t                       i_sam_det,
    input  logic        [             3:0] i_dop_avg_log2,
    input  logic        [             7:0] i_tim_level,
    input  logic        [             3:0] i_tim_hold,
    input  logic        [             3:0] i_tim_max_step,
    input  logic        [             7:0] i_tim_forget,
    input  logic        [             3:0] i_tim_read_log2,
    input  logic        [             7:0] i_tim_read_margin,
    input  centroid_t                      i_centroid,
    input  logic                           i_gain_step,
    input  logic        [GAIN_RATIO_W-1:0] i_gain_ratio,
    input  logic        [GAIN_RATIO_W-1:0] i_gain_inverse,
    output logic                           o_win_valid,
    output win_beat_t                      o_win,
    output desc_t                          o_win_desc,
    output logic                           o_cell_valid,
    output cell_beat_t                     o_cell,
    output desc_t                          o_cell_desc,
    output mode_e                          o_nco_mode,
    output logic signed [  NCO_WORD_W-1:0] o_nco_word,
    output logic                           o_nco_update,
    output logic signed [  SFO_WORD_W-1:0] o_sfo_word,
    output logic                           o_sfo_update,
    output extent_t                        o_extent,
    output trk_status_t                    o_status
);

  localparam int unsigned ERROR_W = 20;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned MOVE_W = 12;
  localparam int unsigned RESIDUE_W = ERROR_W + 6;
  // One sample in the 1/16-sample unit of the timing error
  localparam int unsigned TIM_DEADBAND = 16;
  // The timing detector keeps the filter of 1/4 when locked and takes every
  // profile alone.
  localparam det_cfg_t TIM_DET = '{acc_log2: '0, window_log2: DET_SHIFT_W'(2)};

  // Acquisition words and the integer word restart every loop
  logic restart;
  logic hold_r;
  logic profile_live;
  logic profile_clean;

  assign restart = i_flush || i_timing_valid || i_int_valid;

  // ---------------------------------------------------------------------------
  // Window generator
  // ---------------------------------------------------------------------------
  logic                         win_end;
  mode_e                        win_mode;
  logic        [FFT_ADDR_W-1:0] win_shift;
  logic        [     SEQ_W-1:0] next_seq;
  logic                         move_valid_r;
  logic signed [    MOVE_W-1:0] move_r;

  cdm_trk_win #(
      .MOVE_W(MOVE_W)
  ) u_win (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_bb_valid     (i_bb_valid),
      .i_bb_data      (i_bb_data),
      .i_timing_valid (i_timing_valid),
      .i_timing_count (i_timing_count),
      .i_timing_mode  (i_timing_mode),
      .i_timing_guard (i_timing_guard),
      .i_constellation(i_constellation),
      .i_rate         (i_rate),
      .i_move_valid   (move_valid_r),
      .i_move         (move_r),
      .i_gain_step    (i_gain_step),
      .i_gain_ratio   (i_gain_ratio),
      .i_gain_inverse (i_gain_inverse),
      .o_win_valid    (o_win_valid),
      .o_win          (o_win),
      .o_win_desc     (o_win_desc),
      .o_win_end      (win_end),
      .o_shift        (win_shift),
      .o_next_seq     (next_seq),
      .o_mode         (win_mode)
  );

  // ---------------------------------------------------------------------------
  // Pilot phase and rotator
  // ---------------------------------------------------------------------------
  logic                                   pass_start;
  logic                                   pass_done;
  logic                                   product_valid;
  logic signed [                    31:0] product_re;
  logic signed [                    31:0] product_im;
  logic signed [               BIN_W-1:0] product_centred;
  logic                                   increment_valid;
  logic                                   increment_ok;
  logic signed [             ANGLE_W-1:0] increment;
  logic        [               SEQ_W-1:0] pass_seq;

  logic                                   pilot_valid;
  logic        [cdm_trk_pkg::PILOT_W-1:0] pilot_index;
  cplx_t                                  pilot_new;
  cplx_t                                  pilot_old;

  cdm_trk_rot #(
      .ANGLE_W(ANGLE_W)
  ) u_rot (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_bin_valid      (i_bin_valid),
      .i_bin            (i_bin),
      .i_bin_desc       (i_bin_desc),
      .o_cell_valid     (o_cell_valid),
      .o_cell           (o_cell),
      .o_cell_desc      (o_cell_desc),
      .o_pass_start     (pass_start),
      .o_pass_done      (pass_done),
      .o_product_valid  (product_valid),
      .o_product_re     (product_re),
      .o_product_im     (product_im),
      .o_product_centred(product_centred),
      .o_pilot_valid    (pilot_valid),
      .o_pilot_index    (pilot_index),
      .o_pilot_new      (pilot_new),
      .o_pilot_old      (pilot_old),
      .o_increment_valid(increment_valid),
      .o_increment_ok   (increment_ok),
      .o_increment      (increment),
      .o_pass_seq       (pass_seq)
  );

  // ---------------------------------------------------------------------------
  // Sampling error
  // ---------------------------------------------------------------------------
  logic                      sam_error_valid;
  logic                      sam_error_ok;
  logic signed [ERROR_W-1:0] sam_error;
  logic signed [ERROR_W-1:0] sam_error_acc;
  logic signed [ANGLE_W-1:0] car_acc;
  logic                      car_update;
  logic                      sam_update;

  cdm_trk_err #(
      .ERROR_W(ERROR_W),
      .ANGLE_W(ANGLE_W)
  ) u_err (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_clear          (restart),
      .i_car_acc_log2   (i_car_det.acc_log2),
      .i_sam_acc_log2   (i_sam_det.acc_log2),
      .i_car_commit     (car_update),
      .i_sam_commit     (sam_update),
      .i_pass_start     (pass_start),
      .i_product_valid  (product_valid),
      .i_product_re     (product_re),
      .i_product_im     (product_im),
      .i_product_centred(product_centred),
      .i_pass_done      (pass_done),
      .o_valid          (sam_error_valid),
      .o_ok             (sam_error_ok),
      .o_error          (sam_error),
      .o_error_acc      (sam_error_acc),
      .o_car_acc        (car_acc)
  );

  // ---------------------------------------------------------------------------
  // Doppler readout
  // ---------------------------------------------------------------------------
  logic                 doppler_valid;
  logic [DOPPLER_W-1:0] doppler_spread;

  cdm_trk_dop u_dop (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_clear       (restart),
      .i_avg_log2    (i_dop_avg_log2),
      .i_pass_start  (pass_start),
      .i_gain_step   (i_bin_desc.gain_step),
      .i_gain_inverse(i_bin_desc.gain_inverse),
      .i_pilot_valid (pilot_valid),
      .i_pilot_index (pilot_index),
      .i_pilot_new   (pilot_new),
      .i_pilot_old   (pilot_old),
      .i_commit      (car_update),
      .o_valid       (doppler_valid),
      .o_spread      (doppler_spread)
  );

  // ---------------------------------------------------------------------------
  // Pilot coherence
  // ---------------------------------------------------------------------------
  logic signal_valid;
  logic signal_seen;

  cdm_trk_signal u_signal (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_pass_start     (pass_start),
      .i_product_valid  (product_valid),
      .i_product_re     (product_re),
      .i_product_im     (product_im),
      .i_product_centred(product_centred),
      .i_pass_done      (pass_done),
      .o_valid          (signal_valid),
      .o_signal         (signal_seen)
  );

  // ---------------------------------------------------------------------------
  // Centroid in the profile frame
  // ---------------------------------------------------------------------------
  centroid_t centroid_framed;

  cdm_trk_centroid u_centroid (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (restart),
      .i_ir_valid(i_ir_valid),
      .i_ir_first(i_ir.first),
      .i_ir_mode (i_ir_desc.mode),
      .i_ir_shift(i_ir_desc.win_shift),
      .i_centroid(i_centroid),
      .o_centroid(centroid_framed)
  );

  // ---------------------------------------------------------------------------
  // Impulse-response scan
  // ---------------------------------------------------------------------------
  logic                      profile_valid;
  logic                      profile_usable;
  logic                      profile_jump;
  logic                      profile_fits;
  logic                      guard_fit;
  logic signed [ERROR_W-1:0] tim_error;
  logic        [  SEQ_W-1:0] profile_seq;
  reading_t                  reading;
  logic                      read_move;

  cdm_trk_profile #(
      .ERROR_W(ERROR_W)
  ) u_profile (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (restart),
      .i_hold       (hold_r),
      .i_ir_valid   (i_ir_valid),
      .i_ir         (i_ir),
      .i_ir_desc    (i_ir_desc),
      .i_level      (i_tim_level),
      .i_hold_count (i_tim_hold),
      .i_accept     (profile_clean && profile_live),
      .i_max_step   (i_tim_max_step),
      .i_forget     (i_tim_forget),
      .i_read_log2  (i_tim_read_log2),
      .i_read_margin(i_tim_read_margin),
      .i_centroid   (centroid_framed),
      .o_reading    (reading),
      .o_read_move  (read_move),
      .o_valid      (profile_valid),
      .o_usable     (profile_usable),
      .o_jump       (profile_jump),
      .o_fits       (profile_fits),
      .o_guard_fit  (guard_fit),
      .o_error      (tim_error),
      .o_extent     (o_extent),
      .o_seq        (profile_seq)
  );

  // ---------------------------------------------------------------------------
  // Re-acquisition after a reading move
  // ---------------------------------------------------------------------------
  logic reacquire;
  logic reacquire_wait;
  logic car_reacquiring;
  logic sam_reacquiring;

  cdm_trk_reacquire u_reacquire (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (restart),
      .i_move     (read_move),
      .i_profile  (profile_valid && profile_usable),
      .i_fit      (guard_fit),
      .o_reacquire(reacquire),
      .o_waiting  (reacquire_wait)
  );

  // ---------------------------------------------------------------------------
  // Loop start
  // ---------------------------------------------------------------------------
  // The loops start once the integer word has reached the front end. A pass
  // counts only when its previous symbol was windowed after that send, and a
  // profile only when its own symbol was.
  logic             int_seen_r;
  logic             send_acq_r;
  logic             armed_r;
  logic [SEQ_W-1:0] clean_seq_r;
  logic             pass_open_r;
  logic             profile_open_r;
  logic [SEQ_W-1:0] pass_distance;
  logic [SEQ_W-1:0] profile_distance;
  logic             pass_clean;

  assign pass_distance = pass_seq - clean_seq_r;
  assign profile_distance = profile_seq - clean_seq_r;
  assign pass_clean = armed_r && (pass_open_r || (pass_distance != '0 && !pass_distance[SEQ_W-1]));
  assign profile_clean = armed_r && (profile_open_r || !profile_distance[SEQ_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_timing_valid) begin
      int_seen_r  <= 1'b0;
      send_acq_r  <= 1'b1;
      armed_r     <= 1'b0;
      clean_seq_r <= '0;
    end else begin
      if (i_int_valid) begin
        int_seen_r <= 1'b1;
        send_acq_r <= 1'b1;
        armed_r    <= 1'b0;
      end else if (win_end && send_acq_r) begin
        send_acq_r  <= 1'b0;
        armed_r     <= int_seen_r;
        clean_seq_r <= next_seq;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass errors
  // ---------------------------------------------------------------------------
  // The carrier and sampling errors of a pass are taken together once both
  // have arrived, whichever comes first.
  logic                      car_ready_r;
  logic                      car_ok_r;
  logic                      signal_ready_r;
  logic                      signal_r;
  logic signed [ANGLE_W-1:0] car_value_r;
  logic                      sam_ready_r;
  logic                      sam_ok_r;
  logic signed [ERROR_W-1:0] sam_value_r;
  logic signed [ERROR_W-1:0] sam_acc_r;
  logic signed [ANGLE_W-1:0] car_acc_r;
  logic                      pass_fire;
  logic                      tim_update;
  logic                      profile_take;
  logic                      profile_stale;
  logic                      first_update;
  logic                      jump_update;
  logic                      first_r;

  assign pass_fire = car_ready_r && sam_ready_r && signal_ready_r;
  assign car_update = pass_fire && car_ok_r && signal_r && !hold_r;
  assign sam_update = car_update && sam_ok_r;
  assign profile_take = profile_valid && profile_usable && profile_clean && !profile_stale &&
                        profile_live;
  assign tim_update = profile_take && !first_r && !profile_jump;
  assign first_update = profile_take && first_r;
  assign jump_update = profile_take && !first_r && profile_jump;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart || pass_start) begin
      car_ready_r    <= 1'b0;
      car_ok_r       <= 1'b0;
      car_value_r    <= '0;
      sam_ready_r    <= 1'b0;
      sam_ok_r       <= 1'b0;
      sam_value_r    <= '0;
      sam_acc_r      <= '0;
      car_acc_r      <= '0;
      signal_ready_r <= 1'b0;
      signal_r       <= 1'b0;
    end else begin
      if (increment_valid) begin
        car_ready_r <= 1'b1;
        car_ok_r    <= increment_ok && pass_clean;
        car_value_r <= increment;
      end
      if (sam_error_valid) begin
        sam_ready_r <= 1'b1;
        sam_ok_r    <= sam_error_ok;
        sam_value_r <= sam_error;
        sam_acc_r   <= sam_error_acc;
        car_acc_r   <= car_acc;
      end
      if (signal_valid) begin
        signal_ready_r <= 1'b1;
        signal_r       <= signal_seen;
      end
      if (pass_fire) begin
        car_ready_r    <= 1'b0;
        sam_ready_r    <= 1'b0;
        signal_ready_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      pass_open_r    <= 1'b0;
      profile_open_r <= 1'b0;
    end else begin
      if (car_update) begin
        pass_open_r <= 1'b1;
      end
      if (profile_take) begin
        profile_open_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fade hold
  // ---------------------------------------------------------------------------
  // A clean pass whose pilots are not coherent gives no error. HOLD_PASSES
  // of them in a row hold every loop, because a single one also comes with
  // a deep Doppler fade of one path. The hold ends after RESUME_PASSES
  // coherent passes in a row, and profiles count again from PROFILE_LAG
  // symbols after the releasing pass, because the estimator builds each
  // profile from the pilots of the six symbols before it.
  localparam int unsigned HOLD_PASSES = 2;
  localparam int unsigned RESUME_PASSES = 2;
  localparam int unsigned PROFILE_LAG = 4;

  logic             pass_judged;
  logic [      1:0] miss_count_r;
  logic [      1:0] resume_count_r;
  logic             resume_wait_r;
  logic [SEQ_W-1:0] resume_seq_r;
  logic [SEQ_W-1:0] resume_distance;

  assign pass_judged = pass_fire && car_ok_r;
  assign resume_distance = profile_seq - resume_seq_r;
  assign profile_live = !hold_r && !(resume_wait_r && resume_distance[SEQ_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      hold_r         <= 1'b0;
      miss_count_r   <= '0;
      resume_count_r <= '0;
      resume_wait_r  <= 1'b0;
      resume_seq_r   <= '0;
    end else begin
      if (pass_judged && !signal_r) begin
        resume_count_r <= '0;
        if (32'(miss_count_r) + 1 >= HOLD_PASSES) begin
          hold_r <= 1'b1;
        end else begin
          miss_count_r <= miss_count_r + 1'b1;
        end
      end else if (pass_judged) begin
        miss_count_r <= '0;
        if (hold_r) begin
          resume_count_r <= resume_count_r + 1'b1;
          if (32'(resume_count_r) + 1 >= RESUME_PASSES) begin
            hold_r         <= 1'b0;
            resume_count_r <= '0;
            resume_wait_r  <= 1'b1;
            resume_seq_r   <= pass_seq + SEQ_W'(PROFILE_LAG);
          end
        end
      end
      if (profile_valid && resume_wait_r && !resume_distance[SEQ_W-1]) begin
        resume_wait_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop filters
  // ---------------------------------------------------------------------------
  logic signed [NCO_WORD_W-1:0] car_out;
  logic signed [          31:0] car_error_seen;
  logic signed [          31:0] car_integ;
  logic                         car_lock;
  logic signed [NCO_WORD_W-1:0] sam_out;
  logic signed [          31:0] sam_error_seen;
  logic signed [          31:0] sam_integ;
  logic                         sam_lock;
  logic                         tim_valid;
  logic signed [NCO_WORD_W-1:0] tim_out;
  logic signed [          31:0] tim_error_seen;
  logic signed [          31:0] tim_integ;
  logic                         tim_lock;

  cdm_trk_loop #(
      .ERROR_W(ERROR_W),
      .OUT_W  (NCO_WORD_W)
  ) u_car (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(restart),
      .i_hold(hold_r),
      .i_reacquire(reacquire),
      .i_cfg(i_car_cfg),
      .i_det(i_car_det),
      .i_valid(car_update),
      .i_error(ERROR_W'(car_value_r)),
      .i_detect(ERROR_W'(car_value_r)),
      .i_error_acc(ERROR_W'(car_acc_r)),
      // verilator lint_off PINCONNECTEMPTY
      .o_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .o_out(car_out),
      .o_error(car_error_seen),
      .o_integ(car_integ),
      .o_lock(car_lock),
      .o_reacquiring(car_reacquiring)
  );

  cdm_trk_loop #(
      .ERROR_W(ERROR_W),
      .OUT_W  (NCO_WORD_W)
  ) u_sam (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(restart),
      .i_hold(hold_r),
      .i_reacquire(reacquire),
      .i_cfg(i_sam_cfg),
      .i_det(i_sam_det),
      .i_valid(sam_update),
      .i_error(sam_value_r),
      .i_detect(sam_value_r),
      .i_error_acc(sam_acc_r),
      // verilator lint_off PINCONNECTEMPTY
      .o_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .o_out(sam_out),
      .o_error(sam_error_seen),
      .o_integ(sam_integ),
      .o_lock(sam_lock),
      .o_reacquiring(sam_reacquiring)
  );

  cdm_trk_loop #(
      .ERROR_W (ERROR_W),
      .OUT_W   (NCO_WORD_W),
      .DEADBAND(TIM_DEADBAND)
  ) u_tim (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(restart),
      .i_hold(hold_r),
      .i_reacquire(1'b0),
      .i_cfg(i_tim_cfg),
      .i_det(TIM_DET),
      .i_valid(tim_update),
      .i_error(tim_error),
      .i_detect(profile_fits ? '0 : tim_error),
      .i_error_acc(tim_error),
      .o_valid(tim_valid),
      .o_out(tim_out),
      .o_error(tim_error_seen),
      .o_integ(tim_integ),
      .o_lock(tim_lock),
      // verilator lint_off PINCONNECTEMPTY
      .o_reacquiring()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Window moves
  // ---------------------------------------------------------------------------
  // The timing output in 1/16 sample is added to a residue, the window moves
  // by the rounded whole samples within the step limit, and the residue keeps
  // only the part below half a sample so that a limited move cannot wind up.
  localparam logic signed [RESIDUE_W-1:0] HALF = RESIDUE_W'(8);

  logic                        sum_go_r;
  logic                        step_go_r;
  logic                        left_go_r;
  logic                        sum_first_r;
  logic                        step_first_r;
  logic                        left_first_r;
  logic                        move_first_r;
  logic signed [RESIDUE_W-1:0] residue_r;
  logic signed [RESIDUE_W-1:0] residue_sum_r;
  logic signed [RESIDUE_W-1:0] whole_r;
  logic signed [RESIDUE_W-1:0] step_r;
  logic signed [RESIDUE_W-1:0] left;
  logic signed [RESIDUE_W-1:0] limit;
  logic signed [RESIDUE_W-1:0] half_guard_r;

  // The first move after a restart takes the whole error, up to half the
  // guard, because acquisition leaves the window up to (1 - f)*Ng/2 early
  // and the step limit alone would take a hundred symbols to pull it in.
  // A jump, for an extent that no longer fits the guard, does the same.
  // Neither error enters the filter or the lock detector.
  assign limit = step_first_r ? half_guard_r : RESIDUE_W'(i_tim_max_step);
  assign left  = residue_sum_r - (step_r <<< 4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      half_guard_r <= '0;
    end else if (i_timing_valid) begin
      half_guard_r <= RESIDUE_W'(((i_timing_mode == MODE_8K) ? NU_8K : NU_2K) >>
                                 (6 - 32'(i_timing_guard)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      first_r       <= 1'b1;
      sum_go_r      <= 1'b0;
      step_go_r     <= 1'b0;
      left_go_r     <= 1'b0;
      sum_first_r   <= 1'b0;
      step_first_r  <= 1'b0;
      left_first_r  <= 1'b0;
      move_first_r  <= 1'b0;
      residue_r     <= '0;
      residue_sum_r <= '0;
      whole_r       <= '0;
      step_r        <= '0;
      move_valid_r  <= 1'b0;
      move_r        <= '0;
    end else begin
      sum_go_r     <= tim_valid || first_update || jump_update;
      step_go_r    <= sum_go_r;
      left_go_r    <= step_go_r;
      move_valid_r <= left_go_r;
      step_first_r <= sum_first_r;
      left_first_r <= step_first_r;
      if (first_update || jump_update) begin
        sum_first_r   <= 1'b1;
        first_r       <= 1'b0;
        residue_sum_r <= RESIDUE_W'(tim_error);
      end else if (tim_valid) begin
        sum_first_r   <= 1'b0;
        residue_sum_r <= residue_r + RESIDUE_W'(tim_out);
      end
      if (sum_go_r) begin
        whole_r <= (residue_sum_r + HALF) >>> 4;
      end
      if (step_go_r) begin
        step_r <= (whole_r > limit) ? limit : (whole_r < -limit) ? -limit : whole_r;
      end
      if (left_go_r) begin
        move_r       <= MOVE_W'(step_r);
        move_first_r <= left_first_r;
        if (left_first_r) begin
          residue_r <= '0;
        end else begin
          residue_r <= (left > HALF - 1) ? HALF - 1 : (left < -HALF) ? -HALF : left;
        end
      end
    end
  end

  // Profiles made before the first move or a jump reaches a window would
  // read it a second time, so they are dropped until one from a later window
  // arrives.
  logic             jump_wait_r;
  logic             jump_armed_r;
  logic [SEQ_W-1:0] jump_seq_r;
  logic [SEQ_W-1:0] jump_distance;

  assign jump_distance = profile_seq - jump_seq_r;
  assign profile_stale = jump_wait_r || (jump_armed_r && jump_distance[SEQ_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      jump_wait_r  <= 1'b0;
      jump_armed_r <= 1'b0;
      jump_seq_r   <= '0;
    end else begin
      if (move_valid_r && move_first_r) begin
        jump_wait_r <= 1'b1;
      end else if (jump_wait_r && win_end) begin
        jump_wait_r  <= 1'b0;
        jump_armed_r <= 1'b1;
        jump_seq_r   <= next_seq;
      end else if (profile_valid && jump_armed_r && !jump_distance[SEQ_W-1]) begin
        jump_armed_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front-end words
  // ---------------------------------------------------------------------------
  // Both words go out at a window end, in the guard, so the front end sees at
  // most one update of each per symbol and never one inside a window.
  localparam logic signed [NCO_WORD_W:0] NCO_MAX = (NCO_WORD_W + 1)'(2 ** (NCO_WORD_W - 1) - 1);
  localparam logic signed [NCO_WORD_W-1:0] SFO_MAX = NCO_WORD_W'(2 ** (SFO_WORD_W - 1) - 1);

  logic signed [NCO_WORD_W-1:0] frac_r;
  logic signed [NCO_WORD_W-1:0] int_r;
  logic signed [NCO_WORD_W-1:0] acq_word_r;
  logic signed [  NCO_WORD_W:0] nco_sum;
  logic signed [NCO_WORD_W-1:0] nco_target_r;
  logic signed [SFO_WORD_W-1:0] sfo_target_r;
  logic                         sfo_sent_r;

  assign nco_sum = (NCO_WORD_W + 1)'(acq_word_r) - (NCO_WORD_W + 1)'(car_out);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      frac_r       <= '0;
      int_r        <= '0;
      acq_word_r   <= '0;
      nco_target_r <= '0;
      sfo_target_r <= '0;
      o_nco_word   <= '0;
      o_nco_update <= 1'b0;
      o_nco_mode   <= MODE_2K;
      o_sfo_word   <= '0;
      o_sfo_update <= 1'b0;
      sfo_sent_r   <= 1'b0;
    end else begin
      if (i_timing_valid) begin
        frac_r <= i_frac_word;
      end
      if (i_int_valid) begin
        int_r <= i_int_word;
      end
      acq_word_r <= frac_r + int_r;
      nco_target_r <= (nco_sum > NCO_MAX) ? NCO_WORD_W'(NCO_MAX) :
                      (nco_sum < -NCO_MAX) ? NCO_WORD_W'(-NCO_MAX) : NCO_WORD_W'(nco_sum);
      sfo_target_r <= (sam_out > SFO_MAX) ? SFO_WORD_W'(SFO_MAX) :
                      (sam_out < -SFO_MAX) ? SFO_WORD_W'(-SFO_MAX) : SFO_WORD_W'(sam_out);
      o_nco_update <= 1'b0;
      o_sfo_update <= !sfo_sent_r;
      sfo_sent_r <= 1'b1;
      if (win_end && (nco_target_r != o_nco_word)) begin
        o_nco_word   <= nco_target_r;
        o_nco_update <= 1'b1;
      end
      if (win_end && (sfo_target_r != o_sfo_word)) begin
        o_sfo_word   <= sfo_target_r;
        o_sfo_update <= 1'b1;
      end
      o_nco_mode <= win_mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    o_status                = '0;
    o_status.car_lock       = car_lock;
    o_status.sam_lock       = sam_lock;
    o_status.tim_lock       = tim_lock;
    o_status.tim_fit        = guard_fit;
    o_status.reacquiring    = reacquire_wait || car_reacquiring || sam_reacquiring;
    o_status.car_error      = car_error_seen;
    o_status.car_integ      = car_integ;
    o_status.sam_error      = sam_error_seen;
    o_status.sam_integ      = sam_integ;
    o_status.tim_error      = tim_error_seen;
    o_status.tim_integ      = tim_integ;
    o_status.win_shift      = win_shift;
    o_status.extent         = o_extent;
    o_status.nco_word       = o_nco_word;
    o_status.sfo_word       = o_sfo_word;

    o_status.doppler_valid  = doppler_valid;
    o_status.doppler_spread = doppler_spread;
    o_status.read_valid     = reading.valid;
    o_status.read_moves     = reading.moves;
    o_status.read_centroid  = reading.centroid;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The first clock after a reset sees the values from before it in $past,
  // so these properties start one clock later.
  property p_nco_update_on_window_end;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) $past(
        i_rst_n
    ) && o_nco_update |-> $past(
        win_end
    );
  endproperty
  a_nco_update_on_window_end :
  assert property (p_nco_update_on_window_end)
  else $error("cdm_trk: NCO update away from a window end");

  property p_sfo_update_on_window_end;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) $past(
        i_rst_n
    ) && o_sfo_update && $past(
        sfo_sent_r
    ) |-> $past(
        win_end
    );
  endproperty
  a_sfo_update_on_window_end :
  assert property (p_sfo_update_on_window_end)
  else $error("cdm_trk: sampling update away from a window end");

  property p_move_limit;
    @(posedge i_clk) disable iff (!i_rst_n || restart) move_valid_r && !move_first_r |-> (move_r <= $signed(
        MOVE_W'(i_tim_max_step)
    )) && (move_r >= -$signed(
        MOVE_W'(i_tim_max_step)
    ));
  endproperty
  a_move_limit :
  assert property (p_move_limit)
  else $error("cdm_trk: window move beyond the step limit");
`endif

endmodule
