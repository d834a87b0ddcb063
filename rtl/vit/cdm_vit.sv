// =============================================================================
// cdm_vit.sv : 64-state soft-decision Viterbi decoder
// =============================================================================

module cdm_vit
  import cdm_pkg::*;
  import cdm_vit_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic              i_pair_valid,
    output logic              o_pair_ready,
    input  pair_beat_t        i_pair,
    input  logic        [4:0] i_ber_window_log2,
    output logic              o_bit_valid,
    output bit_beat_t         o_bit,
    output vit_status_t       o_status
);

  // ---------------------------------------------------------------------------
  // Branch metrics
  // ---------------------------------------------------------------------------
  // Correlation metric: +soft when the code bit is 1, -soft when it is 0, and
  // nothing for an erased bit.
  logic                       accept;
  soft_t                      soft_x;
  soft_t                      soft_y;
  logic signed [BRANCH_W-1:0] branch [4];

  assign accept = i_pair_valid && o_pair_ready;
  assign soft_x = i_pair.erase_x ? '0 : i_pair.soft_x;
  assign soft_y = i_pair.erase_y ? '0 : i_pair.soft_y;

  always_comb begin
    for (int code = 0; code < 4; code++) begin
      logic signed [BRANCH_W-1:0] term_x;
      logic signed [BRANCH_W-1:0] term_y;
      term_x       = code[1] ? BRANCH_W'(soft_x) : -BRANCH_W'(soft_x);
      term_y       = code[0] ? BRANCH_W'(soft_y) : -BRANCH_W'(soft_y);
      branch[code] = term_x + term_y;
    end
  end

  // ---------------------------------------------------------------------------
  // Received hard decisions
  // ---------------------------------------------------------------------------
  logic          [STEP_W-1:0] accept_step_r;
  vit_received_t              received_wdata;
  logic                       received_rd;
  logic          [STEP_W-1:0] received_addr;
  vit_received_t              received_rdata;

  assign received_wdata.hard_x  = !i_pair.soft_x[SOFT_W-1] && (i_pair.soft_x != '0);
  assign received_wdata.hard_y  = !i_pair.soft_y[SOFT_W-1] && (i_pair.soft_y != '0);
  assign received_wdata.erase_x = i_pair.erase_x;
  assign received_wdata.erase_y = i_pair.erase_y;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      accept_step_r <= '0;
    end else if (accept) begin
      accept_step_r <= accept_step_r + 1'b1;
    end
  end

  // RAM enables are held off in reset
  cdm_ram_1r1w #(
      .DEPTH(RECEIVED_DEPTH),
      .WIDTH($bits(vit_received_t))
  ) u_received (
      .i_clk  (i_clk),
      .i_we   (accept && i_rst_n),
      .i_waddr(accept_step_r),
      .i_wdata(received_wdata),
      .i_re   (received_rd && i_rst_n),
      .i_raddr(received_addr),
      .o_rdata(received_rdata)
  );

  // ---------------------------------------------------------------------------
  // Add-compare-select
  // ---------------------------------------------------------------------------
  logic              decision_valid;
  logic [STATES-1:0] decision;
  logic              decision_restart;

  cdm_vit_acs u_acs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_start           (accept),
      .i_branch          (branch),
      .i_restart         (i_pair.restart),
      .o_ready           (o_pair_ready),
      .o_decision_valid  (decision_valid),
      .o_decision        (decision),
      .o_decision_restart(decision_restart)
  );

  // ---------------------------------------------------------------------------
  // Survivor memory and trace scheduling
  // ---------------------------------------------------------------------------
  // A trace runs when a run holds TRACE_LENGTH steps and then every
  // DECODE_LENGTH steps. A restart drops the steps of the old run that no
  // trace has decoded yet.
  logic [         STEP_W-1:0] decision_step_r;
  logic [                7:0] run_index_r;
  logic [                7:0] run_index;
  logic                       run_fresh_r;
  logic                       run_primed_r;
  logic                       trace_start_r;
  logic                       trace_first_r;
  logic [         STEP_W-1:0] trace_step_r;
  logic                       trace_due;
  logic                       survivor_rd;
  logic [SURVIVOR_ADDR_W-1:0] survivor_raddr;
  logic [         STATES-1:0] survivor_rdata;

  assign run_index = (decision_restart || run_fresh_r) ? '0 : run_index_r + 1'b1;
  assign trace_due = decision_valid
                  && (run_index[DECODE_INDEX_W-1:0] == DECODE_INDEX_W'(TRACE_PHASE))
                  && ((run_primed_r && !(decision_restart || run_fresh_r))
                      || (32'(run_index) == TRACE_LENGTH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      decision_step_r <= '0;
      run_index_r     <= '0;
      run_fresh_r     <= 1'b1;
      run_primed_r    <= 1'b0;
      trace_start_r   <= 1'b0;
      trace_first_r   <= 1'b0;
      trace_step_r    <= '0;
    end else begin
      trace_start_r <= trace_due;
      if (decision_valid) begin
        decision_step_r <= decision_step_r + 1'b1;
        run_index_r     <= run_index;
        run_fresh_r     <= 1'b0;
        if (decision_restart || run_fresh_r) begin
          run_primed_r <= 1'b0;
        end
        if (trace_due) begin
          run_primed_r  <= 1'b1;
          trace_first_r <= !run_primed_r;
          trace_step_r  <= decision_step_r;
        end
      end
    end
  end

  cdm_ram_1r1w #(
      .DEPTH(SURVIVOR_DEPTH),
      .WIDTH(STATES)
  ) u_survivor (
      .i_clk  (i_clk),
      .i_we   (decision_valid && i_rst_n),
      .i_waddr(decision_step_r[SURVIVOR_ADDR_W-1:0]),
      .i_wdata(decision),
      .i_re   (survivor_rd && i_rst_n),
      .i_raddr(survivor_raddr),
      .o_rdata(survivor_rdata)
  );

  // ---------------------------------------------------------------------------
  // Traceback and output
  // ---------------------------------------------------------------------------
  logic                   bit_valid;
  bit_beat_t              bit_data;
  logic      [STEP_W-1:0] bit_step;
  logic                   bit_warmup;

  cdm_vit_traceback u_traceback (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (trace_start_r),
      .i_start_addr(trace_step_r[SURVIVOR_ADDR_W-1:0]),
      .i_start_step(trace_step_r),
      .i_run_first (trace_first_r),
      .o_rd_en     (survivor_rd),
      .o_rd_addr   (survivor_raddr),
      .i_rd_data   (survivor_rdata),
      .o_bit_valid (bit_valid),
      .o_bit       (bit_data),
      .o_bit_step  (bit_step),
      .o_bit_warmup(bit_warmup)
  );

  // ---------------------------------------------------------------------------
  // Erasure marks
  // ---------------------------------------------------------------------------
  // A run of fully erased pairs is noted by its first step and by the first
  // clean step after it. Output bits from ERASE_MARGIN before the run to
  // ERASE_MARGIN after it carry near_erase. Only one run start is held, so a
  // second run that starts before the output reaches the first is merged into
  // it through the end register.
  localparam int unsigned TAIL_W = $clog2(ERASE_MARGIN + 1);

  logic              pair_erased;
  logic              erased_last_r;
  logic              start_pending_r;
  logic [STEP_W-1:0] start_step_r;
  logic              end_pending_r;
  logic [STEP_W-1:0] end_step_r;
  logic              in_run_r;
  logic [TAIL_W-1:0] tail_r;
  logic [STEP_W-1:0] start_ahead;
  logic              reach_start;
  logic              reach_end;
  logic              near_erase;

  assign pair_erased = i_pair.erase_x && i_pair.erase_y;
  assign start_ahead = start_step_r - bit_step;
  assign reach_start = start_pending_r && (bit_step == start_step_r);
  assign reach_end = end_pending_r && (bit_step == end_step_r);
  assign near_erase  = in_run_r || (tail_r != '0)
                    || (start_pending_r && (32'(start_ahead) <= ERASE_MARGIN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      erased_last_r   <= 1'b0;
      start_pending_r <= 1'b0;
      start_step_r    <= '0;
      end_pending_r   <= 1'b0;
      end_step_r      <= '0;
      in_run_r        <= 1'b0;
      tail_r          <= '0;
    end else begin

      // output side
      if (bit_valid) begin
        if (bit_data.restart) begin
          in_run_r <= 1'b0;
          tail_r   <= '0;
        end else if (tail_r != '0) begin
          tail_r <= tail_r - 1'b1;
        end
        if (reach_start) begin
          in_run_r        <= 1'b1;
          start_pending_r <= 1'b0;
        end
        if (reach_end) begin
          in_run_r      <= 1'b0;
          end_pending_r <= 1'b0;
          tail_r        <= TAIL_W'(ERASE_MARGIN);
        end
      end

      // input side, after the output side so that a new mark wins
      if (accept) begin
        erased_last_r <= pair_erased;
        if (i_pair.restart) begin
          start_pending_r <= pair_erased;
          start_step_r    <= accept_step_r;
          end_pending_r   <= 1'b0;
        end else if (pair_erased && !erased_last_r && !start_pending_r) begin
          start_pending_r <= 1'b1;
          start_step_r    <= accept_step_r;
        end else if (!pair_erased && erased_last_r) begin
          end_pending_r <= 1'b1;
          end_step_r    <= accept_step_r;
        end
      end
    end
  end

  always_comb begin
    o_bit            = bit_data;
    o_bit.near_erase = near_erase;
  end

  assign o_bit_valid = bit_valid;

  // ---------------------------------------------------------------------------
  // Re-encoder
  // ---------------------------------------------------------------------------
  cdm_vit_reencode u_reencode (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_bit_valid      (bit_valid),
      .i_bit            (bit_data),
      .i_bit_step       (bit_step),
      .i_bit_warmup     (bit_warmup),
      .o_received_rd    (received_rd),
      .o_received_addr  (received_addr),
      .i_received       (received_rdata),
      .i_ber_window_log2(i_ber_window_log2),
      .o_status         (o_status)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_pair_stable;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_pair_valid && !o_pair_ready) |=> (i_pair_valid && $stable(
        i_pair
    ));
  endproperty
  a_pair_stable :
  assert property (p_pair_stable)
  else $error("cdm_vit: pair changed before it was taken");

  // The received store must outlast the decoding delay
  property p_received_fresh;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      received_rd |-> ((accept_step_r - received_addr) <= STEP_W'(RECEIVED_DEPTH - 8));
  endproperty
  a_received_fresh :
  assert property (p_received_fresh)
  else $error("cdm_vit: received decisions overwritten before the re-encoder read them");
`endif

endmodule
