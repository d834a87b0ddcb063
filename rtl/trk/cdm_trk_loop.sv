// =============================================================================
// cdm_trk_loop.sv : PI loop filter with lock detector
// =============================================================================

module cdm_trk_loop
  import cdm_pkg::*;
#(
    parameter int unsigned ERROR_W  = 20,
    parameter int unsigned OUT_W    = 24,
    parameter int unsigned DEADBAND = 0,
    parameter int unsigned LOCKED_FILTER_SHIFT = 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_hold,
    input  loop_cfg_t                 i_cfg,
    input  logic                      i_valid,
    input  logic signed [ERROR_W-1:0] i_error,
    input  logic signed [ERROR_W-1:0] i_detect,
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_out,
    output logic signed [       31:0] o_error,
    output logic signed [       31:0] o_integ,
    output logic                      o_lock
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
  logic                           lock_r;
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

  logic signed [     ERROR_W-1:0] drive;
  logic                           lock_fall;

  assign kp = lock_r ? i_cfg.trk_kp : i_cfg.acq_kp;
  assign ki = lock_r ? i_cfg.trk_ki : i_cfg.acq_ki;
  assign kr = lock_r ? i_cfg.trk_kr : i_cfg.acq_kr;

  // The ramp term skips the first RAMP_WAIT updates after a clear or a fall
  // of lock. Their errors come from windows that the loop's output has not
  // reached in full, so a frequency step, left by acquisition or the cause
  // of the fall, would read as a ramp.
  assign ramp_live = wait_r == RAMP_WAIT_W'(RAMP_WAIT);

  // Errors inside the dead band drive no term, so a loop that sits between
  // two output steps holds still. The lock detector sees every error.
  assign drive = ((i_error < $signed(
      ERROR_W'(DEADBAND)
  )) && (i_error > -$signed(
      ERROR_W'(DEADBAND)
  ))) ? '0 : i_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_r       <= '0;
      term_valid_r <= 1'b0;
      prop_r       <= '0;
      step_r       <= '0;
      ramp_step_r  <= '0;
      error_r      <= '0;
      detect_r     <= '0;
    end else begin
      term_valid_r <= i_valid;
      if (i_valid) begin
        prop_r      <= scaled(drive, kp);
        step_r      <= scaled(drive, ki);
        ramp_step_r <= ramp_live ? scaled(drive, kr) : '0;
        error_r     <= i_error;
        detect_r    <= i_detect;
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
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ACC_W-1:0] out_wide;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ramp_add_valid_r <= 1'b0;
      ramp_sum_r       <= '0;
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
      if (ramp_add_valid_r) begin
        ramp_r <= ramp_clamp(ramp_sum_r);
      end
      if (ramp_valid_r) begin
        push_r <= step_hold_r + ramp_r;
      end
      if (push_valid_r) begin
        integ_sum_r <= (ACC_W + 1)'(integ_r) + (ACC_W + 1)'(push_r);
      end
      if (add_valid_r) begin
        integ_r <= clamp(integ_sum_r);
      end
      if (integ_valid_r) begin
        sum_r <= (ACC_W + 1)'(integ_r) + (ACC_W + 1)'(prop_hold_r);
      end
      if (sum_valid_r) begin
        o_out <= OUT_W'(out_wide);
      end
    end
  end

  // The sum is at most 2^23 output LSB, so a 24-bit output never wraps.
  assign out_wide = clamp(sum_r) >>> FRAC_W;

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

  // The short filter decides lock and the long one holds it, so Doppler and
  // phase noise average out without delaying the first lock.
  assign filter_step = lock_r ? (filter_diff_r >>> LOCKED_FILTER_SHIFT) :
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
      if (diff_valid_r) begin
        filter_r <= filter_r + filter_step;
      end
    end
  end

  assign magnitude  = filter_r[FILTER_W-1] ? FILTER_W'(-filter_r) : FILTER_W'(filter_r);
  assign under      = magnitude <= FILTER_W'(i_cfg.lock_thr);
  assign count_next = (LOOP_COUNT_W + 1)'(count_r) + 1'b1;
  assign lock_fall  = filter_valid_r && lock_r && !under && !i_hold;

  // Lock needs lock_count updates in a row under the threshold and falls at
  // the first one above it. A hold clears it at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_hold) begin
      lock_r  <= 1'b0;
      count_r <= '0;
    end else if (filter_valid_r) begin
      if (lock_r || !under) begin
        count_r <= '0;
        lock_r  <= lock_r && under;
      end else if (count_next >= (LOOP_COUNT_W + 1)'(i_cfg.lock_count)) begin
        count_r <= '0;
        lock_r  <= 1'b1;
      end else begin
        count_r <= LOOP_COUNT_W'(count_next);
      end
    end
  end

  assign o_lock  = lock_r;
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
`endif

endmodule
