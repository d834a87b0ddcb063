// =============================================================================
// cdm_vit_acs.sv : time-shared add-compare-select array
// =============================================================================

module cdm_vit_acs
  import cdm_pkg::*;
  import cdm_vit_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_start,
    input  logic signed [BRANCH_W-1:0] i_branch          [4],
    input  logic                       i_restart,
    output logic                       o_ready,
    output logic                       o_decision_valid,
    output logic        [  STATES-1:0] o_decision,
    output logic                       o_decision_restart
);

  localparam int unsigned PHASE_W = $clog2(STEP_CLOCKS);

  // ---------------------------------------------------------------------------
  // Step sequencer
  // ---------------------------------------------------------------------------
  logic                       busy_r;
  logic        [ PHASE_W-1:0] phase_r;
  logic signed [BRANCH_W-1:0] branch_r    [4];
  logic                       restart_r;
  logic                       bank_r;
  logic                       step_bank_r;

  assign o_ready = !busy_r || (phase_r == PHASE_W'(STEP_CLOCKS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r      <= 1'b0;
      phase_r     <= '0;
      bank_r      <= 1'b0;
      step_bank_r <= 1'b0;
      restart_r   <= 1'b0;
    end else begin
      if (i_start) begin
        busy_r      <= 1'b1;
        phase_r     <= '0;
        step_bank_r <= bank_r;
        bank_r      <= !bank_r;
        restart_r   <= i_restart;
      end else if (busy_r) begin
        phase_r <= phase_r + 1'b1;
        if (phase_r == PHASE_W'(STEP_CLOCKS - 1)) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      branch_r <= i_branch;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1, add
  // ---------------------------------------------------------------------------
  // Butterfly j reads states 2j and 2j+1 and writes states j and j+32. Phase c
  // runs butterflies 8c to 8c+7. Candidates are [dest j from 2j, dest j from
  // 2j+1, dest j+32 from 2j, dest j+32 from 2j+1].
  metric_t               metric_r      [          2][STATES];
  metric_t               candidate     [BUTTERFLIES][     4];
  metric_t               candidate_r   [BUTTERFLIES][     4];
  logic                  add_valid_r;
  logic    [PHASE_W-1:0] add_phase_r;
  logic                  add_bank_r;
  logic                  add_restart_r;

  always_comb begin
    for (int b = 0; b < BUTTERFLIES; b++) begin
      logic    [STATE_W-1:0] source0;
      logic    [STATE_W-1:0] source1;
      metric_t               metric0;
      metric_t               metric1;
      source0 = STATE_W'((BUTTERFLIES * 32'(phase_r) + b) * 2);
      source1 = source0 | STATE_W'(1);
      metric0 = restart_r ? '0 : metric_r[step_bank_r][source0];
      metric1 = restart_r ? '0 : metric_r[step_bank_r][source1];
      candidate[b][0] = metric0 + metric_t'(branch_r[branch_code(source0, 1'b0)]);
      candidate[b][1] = metric1 + metric_t'(branch_r[branch_code(source1, 1'b0)]);
      candidate[b][2] = metric0 + metric_t'(branch_r[branch_code(source0, 1'b1)]);
      candidate[b][3] = metric1 + metric_t'(branch_r[branch_code(source1, 1'b1)]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r) begin
      candidate_r   <= candidate;
      add_phase_r   <= phase_r;
      add_bank_r    <= !step_bank_r;
      add_restart_r <= restart_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, compare and select
  // ---------------------------------------------------------------------------
  // Metrics wrap, so the larger of two is found from the sign of their
  // difference. A tie keeps the path from the even state.
  logic    [STATES-1:0] decision_r;
  logic    [STATES-1:0] decision_nxt;
  metric_t              survivor     [BUTTERFLIES][2];
  logic                 choose       [BUTTERFLIES][2];

  always_comb begin
    for (int b = 0; b < BUTTERFLIES; b++) begin
      for (int half = 0; half < 2; half++) begin
        metric_t difference;
        difference        = candidate_r[b][2*half+1] - candidate_r[b][2*half];
        choose[b][half]   = !difference[METRIC_W-1] && (difference != '0);
        survivor[b][half] = choose[b][half] ? candidate_r[b][2*half+1] : candidate_r[b][2*half];
      end
    end
  end

  always_comb begin
    decision_nxt = decision_r;
    for (int b = 0; b < BUTTERFLIES; b++) begin
      decision_nxt[BUTTERFLIES*32'(add_phase_r)+b]    = choose[b][0];
      decision_nxt[BUTTERFLIES*32'(add_phase_r)+b+32] = choose[b][1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int state = 0; state < STATES; state++) begin
          metric_r[bank][state] <= '0;
        end
      end
      decision_r         <= '0;
      o_decision_valid   <= 1'b0;
      o_decision_restart <= 1'b0;
    end else begin
      o_decision_valid <= 1'b0;
      if (add_valid_r) begin
        for (int b = 0; b < BUTTERFLIES; b++) begin
          metric_r[add_bank_r][BUTTERFLIES*32'(add_phase_r)+b]    <= survivor[b][0];
          metric_r[add_bank_r][BUTTERFLIES*32'(add_phase_r)+b+32] <= survivor[b][1];
        end
        decision_r <= decision_nxt;
        if (add_phase_r == PHASE_W'(STEP_CLOCKS - 1)) begin
          o_decision_valid   <= 1'b1;
          o_decision_restart <= add_restart_r;
        end
      end
    end
  end

  assign o_decision = decision_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_start_when_ready;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> o_ready;
  endproperty
  a_start_when_ready :
  assert property (p_start_when_ready)
  else $error("cdm_vit_acs: step started while busy");

  property p_step_length;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_start |=> (busy_r && phase_r == '0) ##1 (phase_r == 1) ##1 (phase_r == 2) ##1 (phase_r == 3);
  endproperty
  a_step_length :
  assert property (p_step_length)
  else $error("cdm_vit_acs: step did not take four clocks");
`endif

endmodule
