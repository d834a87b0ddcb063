// =============================================================================
// cdm_ctrl_lock_prove.sv : proof harness for the lock state machine
// =============================================================================

module cdm_ctrl_lock_prove
  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_soft_reset_nxt,
    input logic                              i_acq_enable_nxt,
    input logic                              i_retune,
    input logic                              i_auto_mode,
    input logic          [              2:0] i_loop_wait,
    input logic                              i_need_frame,
    input logic          [TICK_CLOCKS_W-1:0] i_tick_clocks,
    input logic          [    TIMEOUT_W-1:0] i_timeout       [TIMEOUT_STEPS],
    input logic                              i_symbol_tick,
    input fe_status_t                        i_fe_status,
    input acq_status_t                       i_acq_status,
    input chest_status_t                     i_chest_status,
    input outer_status_t                     i_outer_status,
    input logic          [              2:0] i_loop_lock,
    input logic                              i_tim_fit,
    input logic                              i_frame_sync,
    input logic                              i_phase_mismatch
);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                      flush;
  logic                      agc_restart;
  logic                      acq_start;
  logic                      int_start;
  logic                      int_search;
  logic                      lock;
  lock_state_e               state;
  logic                      lock_gained;
  logic                      lock_lost;
  logic        [COUNT_W-1:0] restart_count;

  cdm_ctrl_lock dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_soft_reset_nxt(i_soft_reset_nxt),
      .i_acq_enable_nxt(i_acq_enable_nxt),
      .i_retune        (i_retune),
      .i_auto_mode     (i_auto_mode),
      .i_loop_wait     (i_loop_wait),
      .i_need_frame    (i_need_frame),
      .i_tick_clocks   (i_tick_clocks),
      .i_timeout       (i_timeout),
      .i_symbol_tick   (i_symbol_tick),
      .i_fe_status     (i_fe_status),
      .i_acq_status    (i_acq_status),
      .i_chest_status  (i_chest_status),
      .i_outer_status  (i_outer_status),
      .i_loop_lock     (i_loop_lock),
      .i_tim_fit       (i_tim_fit),
      .i_frame_sync    (i_frame_sync),
      .i_phase_mismatch(i_phase_mismatch),
      .o_flush         (flush),
      .o_agc_restart   (agc_restart),
      .o_acq_start     (acq_start),
      .o_int_start     (int_start),
      .o_int_search    (int_search),
      .o_lock          (lock),
      .o_state         (state),
      .o_lock_gained   (lock_gained),
      .o_lock_lost     (lock_lost),
      .o_restart_count (restart_count)
  );

  // ---------------------------------------------------------------------------
  // Step deadline model
  // ---------------------------------------------------------------------------
  // A step is entered when the state changes or a flush restarts it. Its
  // ticks are clock periods of i_tick_clocks (at least one clock) in AGC and
  // CP_SEARCH and symbol ticks after. The limit is the largest timeout the
  // step has seen (at least one tick), because a register write may lower
  // the timeout below the ticks already spent.
  localparam int unsigned TICKS_W = TIMEOUT_W + 1;

  logic                            init_r = 1'b1;
  lock_state_e                     last_state_r;
  logic                            go_r;
  logic                            entry;
  logic                            clock_step;
  logic                            symbol_step;
  logic        [TICK_CLOCKS_W-1:0] clocks_r;
  logic        [TICK_CLOCKS_W-1:0] clocks;
  logic                            clock_tick;
  logic                            step_tick;
  logic        [      TICKS_W-1:0] ticks_r;
  logic        [    TIMEOUT_W-1:0] step_timeout;
  logic        [      TICKS_W-1:0] limit_now;
  logic        [      TICKS_W-1:0] limit_r;
  logic        [      TICKS_W-1:0] limit;

  assign entry       = (state != last_state_r) || flush;
  assign clock_step  = state inside {LOCK_AGC, LOCK_CP_SEARCH};
  assign symbol_step = state inside {LOCK_INT_SEARCH, LOCK_LOOP, LOCK_FILL, LOCK_SYNC};
  assign clocks      = entry ? '0 : clocks_r;
  assign clock_tick  = (TICK_CLOCKS_W + 1)'(clocks) + 1'b1 >= (TICK_CLOCKS_W + 1)'(i_tick_clocks);
  assign step_tick   = clock_step ? clock_tick : (symbol_step && i_symbol_tick);

  always_comb begin
    unique case (state)
      LOCK_AGC:        step_timeout = i_timeout[STEP_AGC];
      LOCK_CP_SEARCH:  step_timeout = i_timeout[STEP_CP];
      LOCK_INT_SEARCH: step_timeout = i_timeout[STEP_INT];
      LOCK_LOOP:       step_timeout = i_timeout[STEP_LOOP];
      LOCK_FILL:       step_timeout = i_timeout[STEP_FILL];
      default:         step_timeout = i_timeout[STEP_SYNC];
    endcase
  end

  assign limit_now = (step_timeout == '0) ? TICKS_W'(1) : TICKS_W'(step_timeout);
  assign limit     = (entry || (limit_now > limit_r)) ? limit_now : limit_r;

  always_ff @(posedge i_clk) begin
    init_r       <= 1'b0;
    last_state_r <= state;
    go_r         <= i_rst_n && i_acq_enable_nxt && !i_soft_reset_nxt;
    if (!i_rst_n) begin
      clocks_r <= '0;
      ticks_r  <= '0;
      limit_r  <= '0;
    end else begin
      limit_r <= limit;
      if (entry) begin
        ticks_r <= TICKS_W'(step_tick);
      end else begin
        ticks_r <= ticks_r + TICKS_W'(step_tick);
      end
      if (clock_tick || !clock_step) begin
        clocks_r <= '0;
      end else begin
        clocks_r <= clocks + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lock output model
  // ---------------------------------------------------------------------------
  // o_lock is LOCKED gated by the fit seen in the clock before. A relock
  // needs a lost carrier or sampling loop, phase, estimate or output, never
  // the timing detector or the fit alone.
  logic run_r;
  logic fit_r;
  logic last_lock_r;
  logic gained_r;
  logic lost_r;
  logic cause_r;
  logic cause;

  assign cause = !i_chest_status.pilot_phase_ok || i_chest_status.pilot_phase_fail ||
      (i_frame_sync && i_phase_mismatch) || |(i_loop_wait[1:0] & ~i_loop_lock[1:0]) ||
      !i_chest_status.est_valid || !i_outer_status.delivering || (i_need_frame && !i_frame_sync);

  always_ff @(posedge i_clk) begin
    run_r       <= i_rst_n;
    fit_r       <= !i_loop_wait[2] || i_tim_fit;
    last_lock_r <= lock;
    gained_r    <= lock_gained;
    lost_r      <= lock_lost;
    cause_r     <= cause;
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // ticks_r counts the ticks of the step up to and including the last clock,
  // so reaching the limit means a tick passed that should have ended the step.
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      a_step_deadline : assert (!(clock_step || symbol_step) || entry || (ticks_r < limit_r));
      a_idle_leaves : assert (!(go_r && (state == LOCK_IDLE)));
      a_lock_locked : assert (lock == ((state == LOCK_LOCKED) && fit_r));
      a_locked_from_sync :
      assert (!((state == LOCK_LOCKED) && (last_state_r != LOCK_LOCKED)) ||
                                   (last_state_r == LOCK_SYNC));
    end
  end

  // Induction invariants, on design state read by hierarchical name. A step
  // entered by a relock may carry a design count above its own limit, but
  // then its first tick ends it.
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      inv_clocks : assert (!clock_step || (dut.clock_count_r == clocks));
      inv_ticks_below :
      assert (!(clock_step || symbol_step) || entry || (ticks_r <= TICKS_W'(dut.tick_count_r)));
      inv_count_limit :
      assert (!(clock_step || symbol_step) || entry || (ticks_r == '0) ||
                                (TICKS_W'(dut.tick_count_r) < limit_r));
      inv_last_state : assert (dut.state_r == state);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n && run_r) begin
      a_gained_on_rise : assert (gained_r == (lock && !last_lock_r));
      a_lost_on_fall : assert (lost_r == (!lock && last_lock_r));
      a_relock_cause :
      assert (!((last_state_r >= LOCK_FILL) && (state < last_state_r) &&
                (state >= LOCK_LOOP) && !flush) || cause_r);
    end
  end

  always_comb begin
    if (!init_r) begin
      c_sync_timeout :
      cover (i_rst_n && (state == LOCK_AGC) && flush && (last_state_r == LOCK_SYNC));
      c_locked : cover (i_rst_n && lock);
      c_locked_misfit : cover (i_rst_n && (state == LOCK_LOCKED) && !lock && last_lock_r);
    end
  end

endmodule
