// =============================================================================
// cdm_trk_scan.sv : impulse-response tap placement and extent level
// =============================================================================

module cdm_trk_scan
  import cdm_pkg::*;
#(
    parameter int unsigned POS_W   = FFT_ADDR_W,
    parameter int unsigned PLACE_W = FFT_ADDR_W + 4,
    parameter int unsigned POWER_W = 32
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_hold,
    input  logic                        i_profile_first,
    input  logic                        i_tap_valid,
    input  logic                        i_tap_last,
    input  logic        [IR_ADDR_W-1:0] i_tap,
    input  cplx_t                       i_tap_data,
    input  logic        [    POS_W-1:0] i_base,
    input  logic        [    POS_W-1:0] i_mask,
    input  logic        [          7:0] i_level,
    input  logic signed [  PLACE_W-1:0] i_range_start,
    output logic                        o_tap_valid,
    output logic                        o_tap_last,
    output logic        [  POWER_W-1:0] o_tap_power,
    output logic signed [  PLACE_W-1:0] o_tap_place,
    output logic                        o_tap_above,
    output logic signed [  PLACE_W-1:0] o_range_end,
    output logic                        o_done,
    output logic                        o_usable,
    output logic signed [  PLACE_W-1:0] o_first,
    output logic signed [  PLACE_W-1:0] o_last
);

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
      square_valid_r <= i_tap_valid;
      power_valid_r  <= square_valid_r;
    end
    square_last_r <= i_tap_last;
    square_re_r   <= (2 * SAMPLE_W)'($signed(i_tap_data.re) * $signed(i_tap_data.re));
    square_im_r   <= (2 * SAMPLE_W)'($signed(i_tap_data.im) * $signed(i_tap_data.im));
    square_pos_r  <= ({i_tap, 1'b0} + i_base) & i_mask;
    power_last_r  <= square_last_r;
    power_r       <= power_sum[2*SAMPLE_W] ? '1 : POWER_W'(power_sum);
    power_pos_r   <= square_pos_r;
  end

  // ---------------------------------------------------------------------------
  // Range placement
  // ---------------------------------------------------------------------------
  // The range start of a profile is ready five clocks after its first tap,
  // from the window shift in its descriptor, so every tap waits four clocks.
  localparam int unsigned WAIT = 4;

  logic                      wait_valid_r [WAIT];
  logic                      wait_last_r  [WAIT];
  logic        [POWER_W-1:0] wait_power_r [WAIT];
  logic        [  POS_W-1:0] wait_pos_r   [   2];
  logic        [  POS_W-1:0] offset_pos_r;
  logic signed [PLACE_W-1:0] place_pos_r;
  logic signed [PLACE_W-1:0] range_end_r;
  logic                      scan_valid;
  logic                      scan_last;
  logic        [POWER_W-1:0] scan_power;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int stage = 0; stage < WAIT; stage++) begin
        wait_valid_r[stage] <= 1'b0;
      end
    end else begin
      wait_valid_r[0] <= power_valid_r;
      for (int stage = 1; stage < WAIT; stage++) begin
        wait_valid_r[stage] <= wait_valid_r[stage-1];
      end
    end
    wait_last_r[0]  <= power_last_r;
    wait_power_r[0] <= power_r;
    for (int stage = 1; stage < WAIT; stage++) begin
      wait_last_r[stage]  <= wait_last_r[stage-1];
      wait_power_r[stage] <= wait_power_r[stage-1];
    end
    wait_pos_r[0] <= power_pos_r;
    wait_pos_r[1] <= wait_pos_r[0];
    offset_pos_r  <= (wait_pos_r[1] - POS_W'(i_range_start)) & i_mask;
    place_pos_r   <= i_range_start + $signed(PLACE_W'(offset_pos_r));
    range_end_r   <= i_range_start + $signed(PLACE_W'(i_mask));
  end

  assign scan_valid = wait_valid_r[WAIT-1];
  assign scan_last  = wait_last_r[WAIT-1];
  assign scan_power = wait_power_r[WAIT-1];

  // ---------------------------------------------------------------------------
  // Level steps
  // ---------------------------------------------------------------------------
  // Step k compares the tap with T * 2^k, T the level of the previous peak.
  // floor(p / 2^k) >= T holds exactly when p >= T * 2^k, which keeps the
  // comparison at the power's width.
  localparam int unsigned STEPS = 8;
  localparam int unsigned STEP_W = $clog2(STEPS);

  logic                      peak_known_r;
  logic        [POWER_W-1:0] last_peak_r;
  logic        [POWER_W-1:0] reference_r;
  logic        [POWER_W-1:0] peak_r;
  logic        [POWER_W-1:0] threshold_r;
  logic        [POWER_W+7:0] threshold_wide;
  logic        [        7:0] level_r;
  logic        [       23:0] part_high_r;
  logic        [       23:0] part_low_r;
  logic        [  STEPS-1:0] step_above;
  logic        [  STEPS-1:0] found_r;
  logic signed [PLACE_W-1:0] first_pos_r    [STEPS];
  logic signed [PLACE_W-1:0] last_pos_r     [STEPS];

  // The peak changes at the end of a profile and the level only by a
  // register write, so the split product is ready long before the next
  // profile's first tap.
  assign threshold_wide = {part_high_r, 16'b0} + (POWER_W + 8)'(part_low_r);

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      step_above[step] = (scan_power >> step) >= threshold_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      peak_known_r <= 1'b0;
      last_peak_r  <= '0;
      reference_r  <= '0;
      peak_r       <= '0;
      threshold_r  <= '0;
      level_r      <= '0;
      part_high_r  <= '0;
      part_low_r   <= '0;
      found_r      <= '0;
      for (int step = 0; step < STEPS; step++) begin
        first_pos_r[step] <= '0;
        last_pos_r[step]  <= '0;
      end
    end else begin
      // The level is registered here so that the control unit's wire does
      // not reach the threshold multiply.
      level_r     <= i_level;
      part_high_r <= last_peak_r[POWER_W-1:16] * level_r;
      part_low_r  <= last_peak_r[15:0] * level_r;
      if (i_profile_first) begin
        threshold_r <= POWER_W'(threshold_wide >> 8);
        reference_r <= last_peak_r;
        peak_r      <= '0;
        found_r     <= '0;
      end
      if (scan_valid) begin
        if (scan_power > peak_r) begin
          peak_r <= scan_power;
        end
        for (int step = 0; step < STEPS; step++) begin
          if (step_above[step] && peak_known_r) begin
            found_r[step] <= 1'b1;
            if (!found_r[step] || place_pos_r < first_pos_r[step]) begin
              first_pos_r[step] <= place_pos_r;
            end
            if (!found_r[step] || place_pos_r > last_pos_r[step]) begin
              last_pos_r[step] <= place_pos_r;
            end
          end
        end
        // A profile made during a fade leaves the peak of the last one
        // before it, so the first profile after the fade is read against
        // the channel and not against noise.
        if (scan_last && !i_hold) begin
          peak_known_r <= (scan_power > peak_r) || (peak_r != '0);
          last_peak_r  <= (scan_power > peak_r) ? scan_power : peak_r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step choice
  // ---------------------------------------------------------------------------
  // The rise of the own peak is gathered tap by tap, since Q' >= Q * 2^k
  // holds exactly when some tap has floor(p / 2^k) >= Q. The choice is then
  // ready on the clock after the last tap, which keeps the latency of the
  // extent that the lock output's bound allows.
  logic              done_r;
  logic              counted_r;
  logic [ STEPS-1:1] rise_r;
  logic [STEP_W-1:0] chosen_step;

  always_comb begin
    chosen_step = '0;
    for (int candidate = 1; candidate < STEPS; candidate++) begin
      if (rise_r[candidate]) begin
        chosen_step = STEP_W'(candidate);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_r    <= 1'b0;
      counted_r <= 1'b0;
      rise_r    <= '0;
    end else begin
      done_r <= scan_valid && scan_last;
      if (i_profile_first) begin
        rise_r <= '0;
      end
      if (scan_valid) begin
        for (int candidate = 1; candidate < STEPS; candidate++) begin
          if ((scan_power >> candidate) >= reference_r) begin
            rise_r[candidate] <= 1'b1;
          end
        end
        if (scan_last) begin
          counted_r <= peak_known_r && !i_hold;
        end
      end
    end
  end

  assign o_done = done_r;
  assign o_usable = counted_r && found_r[chosen_step];
  assign o_first = first_pos_r[chosen_step];
  assign o_last = last_pos_r[chosen_step];

  assign o_tap_valid = scan_valid;
  assign o_tap_last = scan_last;
  assign o_tap_power = scan_power;
  assign o_tap_place = place_pos_r;
  assign o_tap_above = step_above[0] && peak_known_r;
  assign o_range_end = range_end_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_steps_nested;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) found_r[STEPS-1:1] != '0 |-> found_r[0];
  endproperty
  a_steps_nested :
  assert property (p_steps_nested)
  else $error("cdm_trk_scan: a higher level step found a tap that step 0 missed");

  property p_peak_in_step;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
        done_r && counted_r && (chosen_step != '0) |-> found_r[chosen_step];
  endproperty
  a_peak_in_step :
  assert property (p_peak_in_step)
  else $error("cdm_trk_scan: the chosen level step holds no tap");
`endif

endmodule
