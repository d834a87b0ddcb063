// =============================================================================
// cdm_ctrl_lock.sv : lock state machine, timeouts and flush
// =============================================================================

module cdm_ctrl_lock
  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // control register, values after this cycle's write
    input logic                     i_soft_reset_nxt,
    input logic                     i_acq_enable_nxt,
    input logic                     i_retune,
    input logic                     i_auto_mode,
    input logic [              2:0] i_loop_wait,
    input logic                     i_need_frame,
    input logic [TICK_CLOCKS_W-1:0] i_tick_clocks,
    input logic [    TIMEOUT_W-1:0] i_timeout       [TIMEOUT_STEPS],
    input logic                     i_symbol_tick,

    // unit status
    input fe_status_t          i_fe_status,
    input acq_status_t         i_acq_status,
    input chest_status_t       i_chest_status,
    input outer_status_t       i_outer_status,
    input logic          [2:0] i_loop_lock,      // timing, sampling, carrier
    input logic                i_tim_fit,
    input logic                i_reacquiring,
    input logic                i_frame_sync,
    input logic                i_phase_mismatch,

    // datapath commands
    output logic o_flush,
    output logic o_agc_restart,
    output logic o_acq_start,
    output logic o_int_start,
    output logic o_int_search,
    output logic o_lock,

    // state and events
    output lock_state_e               o_state,
    output logic                      o_lock_gained,
    output logic                      o_lock_lost,
    output logic        [COUNT_W-1:0] o_restart_count
);

  localparam int unsigned GUARD_W = $clog2(FLUSH_GUARD + 1);
  localparam int unsigned TIMING_LOOP = 2;

  lock_state_e                     state_r;
  lock_state_e                     state_nxt;
  logic                            flush_r;
  logic                            flush_nxt;
  logic                            agc_restart_r;
  logic                            agc_restart_nxt;
  logic                            restart;
  logic                            resume;
  logic                            relock;
  logic                            relocking_r;
  logic                            relock_hold;
  logic                            relock_fresh;
  logic                            count_clear;
  logic                            acq_start_nxt;
  logic        [      GUARD_W-1:0] guard_r;
  logic        [TICK_CLOCKS_W-1:0] clock_count_r;
  logic        [    TIMEOUT_W-1:0] tick_count_r;
  logic                            clock_tick;
  logic                            tick;
  logic                            timed_out;
  logic                            status_usable;
  logic                            phase_lost;
  logic                            loops_lost;
  logic                            offsets_lost;
  logic                            fit_lost;
  logic                            lock_r;
  logic                            lock_nxt;
  logic                            frame_lost;
  logic                            track_lost;
  logic                            step_clear;
  logic        [    TIMEOUT_W-1:0] timeout;
  logic                            acq_start_r;
  logic                            int_start_r;
  logic        [      COUNT_W-1:0] restart_count_r;

  // ---------------------------------------------------------------------------
  // Step timeout
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (state_r)
      LOCK_AGC:        timeout = i_timeout[STEP_AGC];
      LOCK_CP_SEARCH:  timeout = i_timeout[STEP_CP];
      LOCK_INT_SEARCH: timeout = i_timeout[STEP_INT];
      LOCK_LOOP:       timeout = i_timeout[STEP_LOOP];
      LOCK_FILL:       timeout = i_timeout[STEP_FILL];
      default:         timeout = i_timeout[STEP_SYNC];
    endcase
  end

  // no FFT window runs before the correlator has found the timing
  assign clock_tick = (33'(clock_count_r) + 33'd1 >= 33'(i_tick_clocks));

  always_comb begin
    unique case (state_r)
      LOCK_AGC, LOCK_CP_SEARCH:                         tick = clock_tick;
      LOCK_INT_SEARCH, LOCK_LOOP, LOCK_FILL, LOCK_SYNC: tick = i_symbol_tick;
      default:                                          tick = 1'b0;
    endcase
  end

  assign timed_out = tick && (17'(tick_count_r) + 17'd1 >= 17'(timeout));

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  assign status_usable = !flush_r && (guard_r == '0);
  // A frame position against the pilot phase means the phase decision was wrong
  assign phase_lost = !i_chest_status.pilot_phase_ok || i_chest_status.pilot_phase_fail ||
      (i_frame_sync && i_phase_mismatch);
  assign loops_lost = |(i_loop_wait & ~i_loop_lock);
  assign frame_lost = i_need_frame && !i_frame_sync;

  // From FILL on the timing loop's detector no longer relocks. A path
  // outside the guard span only holds o_lock low, because a relock would
  // restart the estimator and the outer decoder for a window that the loop
  // is already moving.
  assign offsets_lost = |(i_loop_wait[TIMING_LOOP-1:0] & ~i_loop_lock[TIMING_LOOP-1:0]);
  assign fit_lost = i_loop_wait[TIMING_LOOP] && !i_tim_fit;
  assign track_lost = phase_lost || offsets_lost;

  always_comb begin
    state_nxt       = state_r;
    flush_nxt       = 1'b0;
    agc_restart_nxt = 1'b0;
    restart         = 1'b0;
    resume          = 1'b0;

    if (i_soft_reset_nxt) begin
      state_nxt       = LOCK_IDLE;
      flush_nxt       = 1'b1;
      agc_restart_nxt = 1'b1;
    end else if (!i_acq_enable_nxt) begin
      state_nxt       = LOCK_IDLE;
      flush_nxt       = (state_r != LOCK_IDLE) || i_retune;
      agc_restart_nxt = (state_r != LOCK_IDLE);
    end else if (state_r == LOCK_IDLE) begin
      state_nxt = LOCK_AGC;
      flush_nxt = i_retune;
    end else if (i_retune) begin
      state_nxt = LOCK_CP_SEARCH;
      flush_nxt = 1'b1;
    end else begin
      if (status_usable && i_auto_mode && i_acq_status.mode_change &&
          state_r >= LOCK_INT_SEARCH) begin
        restart = 1'b1;
        resume  = 1'b1;
      end else if (status_usable) begin
        unique case (state_r)
          LOCK_AGC: begin
            if (i_fe_status.agc_lock) begin
              state_nxt = LOCK_CP_SEARCH;
            end
          end
          LOCK_CP_SEARCH: begin
            if (i_acq_status.found) begin
              state_nxt = LOCK_INT_SEARCH;
            end
          end
          LOCK_INT_SEARCH: begin
            if (i_acq_status.int_fail) begin
              restart = 1'b1;
            end else if (i_acq_status.int_done) begin
              state_nxt = LOCK_LOOP;
            end
          end
          LOCK_LOOP: begin
            if (!phase_lost && !loops_lost) begin
              state_nxt = LOCK_FILL;
            end
          end
          LOCK_FILL: begin
            if (track_lost) begin
              state_nxt = LOCK_LOOP;
            end else if (i_chest_status.est_valid) begin
              state_nxt = LOCK_SYNC;
            end
          end
          LOCK_SYNC: begin
            if (track_lost) begin
              state_nxt = LOCK_LOOP;
            end else if (!i_chest_status.est_valid) begin
              state_nxt = LOCK_FILL;
            end else if (i_outer_status.delivering && !frame_lost && !i_reacquiring) begin
              // The loops' re-acquisition and the estimates of its symbols
              // still hold the residual of the wrong reading.
              state_nxt = LOCK_LOCKED;
            end
          end
          LOCK_LOCKED: begin
            if (track_lost) begin
              state_nxt = LOCK_LOOP;
            end else if (!i_chest_status.est_valid) begin
              state_nxt = LOCK_FILL;
            end else if (!i_outer_status.delivering || frame_lost) begin
              state_nxt = LOCK_SYNC;
            end
          end
          default: ;
        endcase
      end

      // progress or relock in the same clock beats the timeout
      if (state_nxt == state_r && !restart && timed_out) begin
        restart = 1'b1;
      end

      // A mode change keeps the tuner gain and goes back to the correlator
      if (restart) begin
        state_nxt       = resume ? LOCK_CP_SEARCH : LOCK_AGC;
        flush_nxt       = 1'b1;
        agc_restart_nxt = !resume;
      end
    end
  end

  assign step_clear = (state_nxt != state_r) || flush_nxt;

  // o_lock waits in LOCKED for a profile that fits the guard span
  assign lock_nxt = (state_nxt == LOCK_LOCKED) && !fit_lost;

  // ---------------------------------------------------------------------------
  // Relock count
  // ---------------------------------------------------------------------------
  // A relock keeps the step count running until LOCKED is regained, so a
  // state that cycles between the tracking steps still meets its timeout.
  assign relock = !flush_nxt && (state_nxt < state_r) && (state_nxt >= LOCK_LOOP);
  assign relock_hold = (relock || relocking_r) && !flush_nxt &&
      (state_nxt inside {LOCK_LOOP, LOCK_FILL, LOCK_SYNC});

  // A relock that begins in SYNC counts afresh from the dropout, because SYNC
  // may wait longer than TO_LOOP or TO_FILL for frame sync.
  assign relock_fresh = relock && !relocking_r && (state_r == LOCK_SYNC);
  assign count_clear = flush_nxt || relock_fresh || ((state_nxt != state_r) && !relock_hold);

  // The correlator starts once the flush that entered CP_SEARCH is over
  assign acq_start_nxt = (state_nxt == LOCK_CP_SEARCH) && !flush_nxt &&
      ((state_r != LOCK_CP_SEARCH) || flush_r);

  // ---------------------------------------------------------------------------
  // State, counters and commands
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= LOCK_IDLE;
      lock_r          <= 1'b0;
      flush_r         <= 1'b0;
      agc_restart_r   <= 1'b0;
      relocking_r     <= 1'b0;
      guard_r         <= '0;
      clock_count_r   <= '0;
      tick_count_r    <= '0;
      acq_start_r     <= 1'b0;
      int_start_r     <= 1'b0;
      restart_count_r <= '0;
    end else begin
      state_r       <= state_nxt;
      lock_r        <= lock_nxt;
      flush_r       <= flush_nxt;
      agc_restart_r <= agc_restart_nxt;
      relocking_r   <= relock_hold;
      acq_start_r   <= acq_start_nxt;
      int_start_r   <= (state_nxt == LOCK_INT_SEARCH) && step_clear;

      if (flush_r) begin
        guard_r <= GUARD_W'(FLUSH_GUARD);
      end else if (guard_r != '0) begin
        guard_r <= guard_r - 1'b1;
      end

      if (step_clear || clock_tick || !(state_r inside {LOCK_AGC, LOCK_CP_SEARCH})) begin
        clock_count_r <= '0;
      end else begin
        clock_count_r <= clock_count_r + 1'b1;
      end

      if (count_clear) begin
        tick_count_r <= '0;
      end else if (tick && tick_count_r != '1) begin
        tick_count_r <= tick_count_r + 1'b1;
      end

      if (restart) begin
        restart_count_r <= restart_count_r + 1'b1;
      end
    end
  end

  assign o_flush         = flush_r;
  assign o_agc_restart   = agc_restart_r;
  assign o_acq_start     = acq_start_r;
  assign o_int_start     = int_start_r;
  assign o_int_search    = (state_r == LOCK_INT_SEARCH);
  assign o_lock          = lock_r;
  assign o_state         = state_r;
  assign o_lock_gained   = lock_nxt && !lock_r;
  assign o_lock_lost     = lock_r && !lock_nxt;
  assign o_restart_count = restart_count_r;

  logic unused_status;

  assign unused_status = ^{i_fe_status.agc_gain, i_fe_status.clip_count, i_fe_status.adc_power,
                           i_acq_status.mode, i_acq_status.guard, i_acq_status.int_offset,
                           i_outer_status.sync, i_outer_status.packet_count,
                           i_outer_status.corrected_bytes,
                           i_outer_status.corrected_bits, i_outer_status.uncorrectable,
                           i_outer_status.drop_count, i_outer_status.drop_pulse};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_state_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        state_r
    );
  endproperty
  a_state_known :
  assert property (p_state_known)
  else $error("cdm_ctrl_lock: state unknown");

  property p_lock_only_locked;
    @(posedge i_clk) disable iff (!i_rst_n) o_lock |-> (state_r == LOCK_LOCKED);
  endproperty
  a_lock_only_locked :
  assert property (p_lock_only_locked)
  else $error("cdm_ctrl_lock: o_lock outside LOCKED");

  property p_locked_via_sync;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r != LOCK_LOCKED) ##1 (state_r == LOCK_LOCKED) |-> $past(
        state_r
    ) == LOCK_SYNC;
  endproperty
  a_locked_via_sync :
  assert property (p_locked_via_sync)
  else $error("cdm_ctrl_lock: LOCKED entered from a step other than SYNC");

  // Lock is reported only while the outer decoder delivers packets
  property p_locked_delivering;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r != LOCK_LOCKED) ##1 (state_r == LOCK_LOCKED) |-> $past(
        i_outer_status.delivering
    );
  endproperty
  a_locked_delivering :
  assert property (p_locked_delivering)
  else $error("cdm_ctrl_lock: LOCKED entered before the outer decoder delivered");

  property p_idle_in_soft_reset;
    @(posedge i_clk) disable iff (!i_rst_n) i_soft_reset_nxt |=> (state_r == LOCK_IDLE && o_flush);
  endproperty
  a_idle_in_soft_reset :
  assert property (p_idle_in_soft_reset)
  else $error("cdm_ctrl_lock: soft reset without IDLE and flush");

  property p_flush_restarts;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_flush |-> (state_r inside {LOCK_IDLE, LOCK_AGC, LOCK_CP_SEARCH});
  endproperty
  a_flush_restarts :
  assert property (p_flush_restarts)
  else $error("cdm_ctrl_lock: flush outside IDLE, AGC or CP_SEARCH");

  property p_agc_restart_in_flush;
    @(posedge i_clk) disable iff (!i_rst_n) o_agc_restart |-> o_flush && state_r != LOCK_CP_SEARCH;
  endproperty
  a_agc_restart_in_flush :
  assert property (p_agc_restart_in_flush)
  else $error("cdm_ctrl_lock: AGC restart outside a flush into IDLE or AGC");

  property p_acq_start_clear;
    @(posedge i_clk) disable iff (!i_rst_n) o_acq_start |-> !o_flush;
  endproperty
  a_acq_start_clear :
  assert property (p_acq_start_clear)
  else $error("cdm_ctrl_lock: correlator start during a flush");

  // A relock count runs only between the tracking steps
  property p_relocking_steps;
    @(posedge i_clk) disable iff (!i_rst_n)
      relocking_r |-> state_r inside {LOCK_LOOP, LOCK_FILL, LOCK_SYNC};
  endproperty
  a_relocking_steps :
  assert property (p_relocking_steps)
  else $error("cdm_ctrl_lock: relock count outside LOOP, FILL and SYNC");

  // A relock from SYNC enters its step with the count at 0
  property p_relock_fresh_count;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == LOCK_SYNC && !relocking_r) ##1 (relocking_r && state_r < LOCK_SYNC) |->
      tick_count_r == '0;
  endproperty
  a_relock_fresh_count :
  assert property (p_relock_fresh_count)
  else $error("cdm_ctrl_lock: relock from SYNC kept the count of SYNC");

  // LOCKED is never held a clock past a selected carrier or sampling loop
  // losing lock
  property p_locked_with_loops;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_lock && status_usable && offsets_lost) |=> (state_r != LOCK_LOCKED);
  endproperty
  a_locked_with_loops :
  assert property (p_locked_with_loops)
  else $error("cdm_ctrl_lock: LOCKED held after a loop lost lock");

  property p_locked_after_reacquisition;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == LOCK_SYNC) && i_reacquiring |=> (state_r != LOCK_LOCKED);
  endproperty
  a_locked_after_reacquisition :
  assert property (p_locked_after_reacquisition)
  else $error("cdm_ctrl_lock: LOCKED entered during a re-acquisition of the loops");

  property p_lock_needs_fit;
    @(posedge i_clk) disable iff (!i_rst_n) fit_lost |=> !o_lock;
  endproperty
  a_lock_needs_fit :
  assert property (p_lock_needs_fit)
  else $error("cdm_ctrl_lock: o_lock high after a profile outside the guard span");

  // A misfit alone never moves the state
  property p_fit_no_relock;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r >= LOCK_FILL) && status_usable && !phase_lost && !offsets_lost &&
      i_chest_status.est_valid && (state_r != LOCK_LOCKED || (i_outer_status.delivering &&
      !frame_lost)) && !i_retune && i_acq_enable_nxt && !i_soft_reset_nxt &&
      !(i_auto_mode && i_acq_status.mode_change) && !timed_out |=>
      (state_r >= $past(
        state_r
    ));
  endproperty
  a_fit_no_relock :
  assert property (p_fit_no_relock)
  else $error("cdm_ctrl_lock: relock without a lost loop, phase, estimate or output");

  property p_int_search_state;
    @(posedge i_clk) disable iff (!i_rst_n) o_int_start |-> o_int_search;
  endproperty
  a_int_search_state :
  assert property (p_int_search_state)
  else $error("cdm_ctrl_lock: integer search start outside its step");
`endif

  // ---------------------------------------------------------------------------
  // Step deadlines
  // ---------------------------------------------------------------------------
  // Every step but IDLE and LOCKED ends by the tick that reaches the largest
  // timeout it has seen since it was entered, at least one tick. A relock that
  // carries the count across steps only ends a step sooner.
`ifndef SYNTHESIS
  localparam int unsigned CHECK_TICKS_W = TIMEOUT_W + 1;

  lock_state_e                     check_state_r;
  logic                            check_entry;
  logic                            check_clock_step;
  logic                            check_symbol_step;
  logic        [TICK_CLOCKS_W-1:0] check_clocks_r;
  logic        [TICK_CLOCKS_W-1:0] check_clocks;
  logic                            check_clock_tick;
  logic                            check_tick;
  logic        [CHECK_TICKS_W-1:0] check_ticks_r;
  logic        [CHECK_TICKS_W-1:0] check_limit_now;
  logic        [CHECK_TICKS_W-1:0] check_limit;
  logic        [CHECK_TICKS_W-1:0] check_limit_r;

  assign check_entry = (state_r != check_state_r) || flush_r;
  assign check_clock_step = state_r inside {LOCK_AGC, LOCK_CP_SEARCH};
  assign check_symbol_step = state_r inside {LOCK_INT_SEARCH, LOCK_LOOP, LOCK_FILL, LOCK_SYNC};
  assign check_clocks = check_entry ? '0 : check_clocks_r;
  assign check_clock_tick = (TICK_CLOCKS_W + 1)'(check_clocks) + 1'b1 >=
      (TICK_CLOCKS_W + 1)'(i_tick_clocks);
  assign check_tick = check_clock_step ? check_clock_tick : (check_symbol_step && i_symbol_tick);
  assign check_limit_now = (timeout == '0) ? CHECK_TICKS_W'(1) : CHECK_TICKS_W'(timeout);
  assign check_limit = (check_entry || (check_limit_now > check_limit_r)) ? check_limit_now
                                                                          : check_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_state_r  <= LOCK_IDLE;
      check_clocks_r <= '0;
      check_ticks_r  <= '0;
      check_limit_r  <= '0;
    end else begin
      check_state_r <= state_r;
      check_limit_r <= check_limit;
      check_ticks_r <= (check_entry ? '0 : check_ticks_r) + CHECK_TICKS_W'(check_tick);
      if (check_clock_tick || !check_clock_step) begin
        check_clocks_r <= '0;
      end else begin
        check_clocks_r <= check_clocks + 1'b1;
      end
    end
  end

  property p_step_deadline;
    @(posedge i_clk) disable iff (!i_rst_n)
      ((check_clock_step || check_symbol_step) && !check_entry) |-> (check_ticks_r < check_limit_r);
  endproperty
  a_step_deadline :
  assert property (p_step_deadline)
  else $error("cdm_ctrl_lock: step held past its timeout");

  property p_idle_leaves;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_acq_enable_nxt && !i_soft_reset_nxt) |=> (state_r != LOCK_IDLE);
  endproperty
  a_idle_leaves :
  assert property (p_idle_leaves)
  else $error("cdm_ctrl_lock: IDLE held with acquisition enabled");

  property p_lock_in_locked;
    @(posedge i_clk) disable iff (!i_rst_n) (state_nxt == LOCK_LOCKED) && !fit_lost |=> o_lock;
  endproperty
  a_lock_in_locked :
  assert property (p_lock_in_locked)
  else $error("cdm_ctrl_lock: LOCKED without o_lock on a fitting profile");
`endif

endmodule
