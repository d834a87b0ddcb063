// =============================================================================
// cdm_chest_phase.sv : scattered-pilot phase over four symbols
// =============================================================================

module cdm_chest_phase
  import cdm_pkg::*;
  import cdm_chest_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_flush,
    input  logic          i_restart,
    input  logic          i_energy_valid,
    input  energy_t       i_energy      [PILOT_PERIOD],
    input  logic    [3:0] i_phase_run,
    output logic          o_decided,
    output logic          o_ok,
    output logic          o_fail,
    output logic          o_moved,
    output logic    [1:0] o_phase,
    output logic          o_busy
);

  localparam int unsigned STEPS = 6;

  // ---------------------------------------------------------------------------
  // Energy history
  // ---------------------------------------------------------------------------
  // history_r[j][o] is the power on offset o of the symbol j symbols back.
  energy_t             history_r[PILOT_PERIOD][PILOT_PERIOD];
  logic    [      2:0] filled_r;
  logic    [STEPS-1:0] step_r;
  logic                clear;

  assign clear = !i_rst_n || i_flush || i_restart;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      filled_r <= '0;
      step_r   <= '0;
    end else begin
      step_r <= {step_r[STEPS-2:0], i_energy_valid};
      if (i_energy_valid && filled_r != 3'(PILOT_PERIOD)) begin
        filled_r <= filled_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_energy_valid) begin
      history_r[0] <= i_energy;
      for (int back = 1; back < PILOT_PERIOD; back++) begin
        history_r[back] <= history_r[back-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hypothesis sums
  // ---------------------------------------------------------------------------
  // Hypothesis h says the newest symbol has phase h, so the symbol j back
  // had its pilots on offset h - j.
  logic [METRIC_W-1:0] near_r       [PILOT_PERIOD];
  logic [METRIC_W-1:0] far_r        [PILOT_PERIOD];
  logic [METRIC_W-1:0] metric_r     [PILOT_PERIOD];
  logic [METRIC_W-1:0] best_low_r;
  logic [METRIC_W-1:0] best_high_r;
  logic [         1:0] index_low_r;
  logic [         1:0] index_high_r;
  logic [         1:0] winner;

  always_ff @(posedge i_clk) begin
    for (int hypothesis = 0; hypothesis < PILOT_PERIOD; hypothesis++) begin
      near_r[hypothesis] <= METRIC_W'(history_r[0][hypothesis])
                          + METRIC_W'(history_r[1][(hypothesis + 3) & 3]);
      far_r[hypothesis]  <= METRIC_W'(history_r[2][(hypothesis + 2) & 3])
                          + METRIC_W'(history_r[3][(hypothesis + 1) & 3]);
      metric_r[hypothesis] <= near_r[hypothesis] + far_r[hypothesis];
    end

    best_low_r   <= (metric_r[1] > metric_r[0]) ? metric_r[1] : metric_r[0];
    index_low_r  <= (metric_r[1] > metric_r[0]) ? 2'd1 : 2'd0;
    best_high_r  <= (metric_r[3] > metric_r[2]) ? metric_r[3] : metric_r[2];
    index_high_r <= (metric_r[3] > metric_r[2]) ? 2'd3 : 2'd2;
  end

  assign winner = (best_high_r > best_low_r) ? index_high_r : index_low_r;

  // ---------------------------------------------------------------------------
  // Evidence
  // ---------------------------------------------------------------------------
  // A winner is strong when its metric reaches 3/2 of the metric of the
  // counted phase. A 0 dB echo at Nu/4 switched inside the history stays
  // below about 1.4, while four symbols of a moved phase give about 1.78.
  logic [METRIC_W-1:0] predicted_metric_r;
  logic [METRIC_W-1:0] best_r;
  logic [  METRIC_W:0] threshold_r;
  logic [         1:0] winner_r;
  logic [         1:0] decided_winner_r;
  logic                strong_r;
  logic [         1:0] phase_r;

  always_ff @(posedge i_clk) begin
    predicted_metric_r <= metric_r[phase_r+2'd1];

    best_r <= (best_high_r > best_low_r) ? best_high_r : best_low_r;
    winner_r <= winner;
    threshold_r <= (METRIC_W + 1)'(predicted_metric_r) + (METRIC_W + 1)'(predicted_metric_r >> 1);

    strong_r <= ((METRIC_W + 1)'(best_r) >= threshold_r);
    decided_winner_r <= winner_r;
  end

  // ---------------------------------------------------------------------------
  // Decision, flywheel and move
  // ---------------------------------------------------------------------------
  // The first full history decides, and the phase is then counted forward.
  // A winner other than the counted phase is a disagreement, and the held
  // phase is kept through the run of disagreements that follows. Each one
  // adds 1 to the run count, or 2 when it is strong and continues the
  // candidate of the one before (the first of a run always continues). When
  // the count reaches i_phase_run, a run that always continued moves the
  // phase to the winner in place, and any other run drops the phase.
  logic       decided_r;
  logic       ok_r;
  logic       fail_r;
  logic       moved_r;
  logic [3:0] run_r;
  logic [1:0] candidate_r;
  logic       mixed_r;
  logic [3:0] run_limit;
  logic [1:0] predicted;
  logic       disagree;
  logic       continues;
  logic [4:0] count;
  logic       run_end;
  logic       decide;

  assign decide    = step_r[STEPS-1] && filled_r == 3'(PILOT_PERIOD);
  assign run_limit = (i_phase_run == '0) ? 4'd1 : i_phase_run;
  assign predicted = phase_r + 2'd1;
  assign disagree  = (decided_winner_r != predicted);
  assign continues = (run_r == '0) || (decided_winner_r == candidate_r + 2'd1);
  assign count     = 5'(run_r) + ((continues && strong_r) ? 5'd2 : 5'd1);
  assign run_end   = (count >= 5'(run_limit));

  always_ff @(posedge i_clk) begin
    if (clear) begin
      decided_r   <= 1'b0;
      ok_r        <= 1'b0;
      fail_r      <= 1'b0;
      moved_r     <= 1'b0;
      phase_r     <= '0;
      run_r       <= '0;
      candidate_r <= '0;
      mixed_r     <= 1'b0;
    end else if (decide) begin
      moved_r <= 1'b0;
      run_r   <= '0;
      mixed_r <= 1'b0;
      if (!decided_r) begin
        decided_r <= 1'b1;
        ok_r      <= 1'b1;
        phase_r   <= decided_winner_r;
      end else if (!disagree) begin
        phase_r <= predicted;
        ok_r    <= 1'b1;
        fail_r  <= 1'b0;
      end else if (!ok_r) begin
        phase_r <= decided_winner_r;
      end else if (run_end && !mixed_r && continues) begin
        phase_r <= decided_winner_r;
        moved_r <= 1'b1;
      end else if (run_end) begin
        ok_r    <= 1'b0;
        fail_r  <= 1'b1;
        phase_r <= decided_winner_r;
      end else begin
        phase_r     <= predicted;
        run_r       <= count[3:0];
        candidate_r <= decided_winner_r;
        mixed_r     <= mixed_r || !continues;
      end
    end
  end

  assign o_decided = decided_r;
  assign o_ok      = ok_r;
  assign o_fail    = fail_r;
  assign o_moved   = moved_r;
  assign o_phase   = phase_r;
  assign o_busy    = |step_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_ok_needs_decision;
    @(posedge i_clk) disable iff (!i_rst_n) o_ok |-> o_decided && !o_fail;
  endproperty
  a_ok_needs_decision :
  assert property (p_ok_needs_decision)
  else $error("cdm_chest_phase: phase reported good without a decision");

  property p_energy_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_energy_valid |-> !o_busy;
  endproperty
  a_energy_spacing :
  assert property (p_energy_spacing)
  else $error("cdm_chest_phase: symbol energy while a decision is running");

  property p_move_while_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_moved |-> o_ok && !o_fail;
  endproperty
  a_move_while_held :
  assert property (p_move_while_held)
  else $error("cdm_chest_phase: phase moved without a held phase");

  property p_mixed_in_run;
    @(posedge i_clk) disable iff (!i_rst_n) mixed_r |-> run_r != '0;
  endproperty
  a_mixed_in_run :
  assert property (p_mixed_in_run)
  else $error("cdm_chest_phase: mixed run flagged outside a run");

  property p_run_while_held;
    @(posedge i_clk) disable iff (!i_rst_n) run_r != '0 |-> o_ok;
  endproperty
  a_run_while_held :
  assert property (p_run_while_held)
  else $error("cdm_chest_phase: disagreement run counted without a held phase");
`endif

endmodule
