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
    output logic    [1:0] o_phase,
    output logic          o_busy
);

  localparam int unsigned STEPS = 4;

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
  // Decision and flywheel
  // ---------------------------------------------------------------------------
  // The first full history decides, and the phase is then counted forward.
  // A winner other than the counted phase is a disagreement. The held phase
  // is kept through a run of disagreements shorter than i_phase_run, because
  // an echo switched on or off inside the history can outvote the right phase
  // for two symbols in a row. The last symbol of the run drops the phase and
  // takes the winner, and the next agreement restores it.
  logic       decided_r;
  logic       ok_r;
  logic       fail_r;
  logic [1:0] phase_r;
  logic [3:0] run_r;
  logic [3:0] run_limit;
  logic [1:0] predicted;
  logic       disagree;
  logic       run_end;

  assign run_limit = (i_phase_run == '0) ? 4'd1 : i_phase_run;
  assign predicted = phase_r + 2'd1;
  assign disagree  = (winner != predicted);
  assign run_end   = (5'(run_r) + 5'd1 >= 5'(run_limit));

  always_ff @(posedge i_clk) begin
    if (clear) begin
      decided_r <= 1'b0;
      ok_r      <= 1'b0;
      fail_r    <= 1'b0;
      phase_r   <= '0;
      run_r     <= '0;
    end else if (step_r[STEPS-1] && filled_r == 3'(PILOT_PERIOD)) begin
      run_r <= '0;
      if (!decided_r) begin
        decided_r <= 1'b1;
        ok_r      <= 1'b1;
        phase_r   <= winner;
      end else if (!disagree) begin
        phase_r <= predicted;
        ok_r    <= 1'b1;
        fail_r  <= 1'b0;
      end else if (!ok_r || run_end) begin
        ok_r    <= 1'b0;
        fail_r  <= 1'b1;
        phase_r <= winner;
      end else begin
        phase_r <= predicted;
        run_r   <= run_r + 1'b1;
      end
    end
  end

  assign o_decided = decided_r;
  assign o_ok      = ok_r;
  assign o_fail    = fail_r;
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

  property p_run_while_held;
    @(posedge i_clk) disable iff (!i_rst_n) run_r != '0 |-> o_ok;
  endproperty
  a_run_while_held :
  assert property (p_run_while_held)
  else $error("cdm_chest_phase: disagreement run counted without a held phase");
`endif

endmodule
