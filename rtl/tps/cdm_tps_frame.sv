// =============================================================================
// cdm_tps_frame.sv : TPS frame and superframe sync, bit latch
// =============================================================================

module cdm_tps_frame
  import cdm_pkg::*;
  import cdm_tps_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_symbol_valid,
    input  tps_symbol_t                  i_symbol,
    input  logic        [TPS_SYNC_W-1:0] i_sync_word,
    input  logic        [           3:0] i_confirm,
    input  logic        [           3:0] i_miss,
    input  logic        [ SYM_IDX_W-1:0] i_frame_num_pos,
    input  logic        [           3:0] i_phase_run,
    output frame_ref_t                   o_frame_ref,
    output tps_status_t                  o_status
);

  // ---------------------------------------------------------------------------
  // Frame position of the closed symbol
  // ---------------------------------------------------------------------------
  // The index advances by the sequence step modulo 68. A step of up to 255
  // leaves at most four subtractions, done one per clock.
  frame_step_e                 step_r;
  // The step is used on arrival only
  // verilator lint_off UNUSEDSIGNAL
  tps_symbol_t                 symbol_r;
  // verilator lint_on UNUSEDSIGNAL
  logic        [    SUM_W-1:0] sum_r;
  logic        [SYM_IDX_W-1:0] index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      step_r <= STEP_IDLE;
      sum_r  <= '0;
    end else begin
      unique case (step_r)
        STEP_IDLE: begin
          if (i_symbol_valid) begin
            sum_r  <= SUM_W'(index_r) + SUM_W'(i_symbol.step);
            step_r <= STEP_REDUCE;
          end
        end
        STEP_REDUCE: begin
          if (sum_r >= SUM_W'(SYMBOLS_PER_FRAME)) begin
            sum_r <= sum_r - SUM_W'(SYMBOLS_PER_FRAME);
          end else begin
            step_r <= STEP_UPDATE;
          end
        end
        default: begin
          step_r <= STEP_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_IDLE && i_symbol_valid) begin
      symbol_r <= i_symbol;
    end
  end

  // ---------------------------------------------------------------------------
  // Decided bits
  // ---------------------------------------------------------------------------
  // Decisions shift in at the top, so after s67 bit i holds s(i+1).
  logic                  update;
  // s(i+1) leaves at bit 0 when the next decision shifts in
  // verilator lint_off UNUSEDSIGNAL
  logic [  TPS_BITS-1:0] bits_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [  TPS_BITS-1:0] bits_new;
  logic [     RUN_W-1:0] run_r;
  logic [     RUN_W-1:0] run_new;
  logic [TPS_SYNC_W-1:0] word;
  logic                  sync_seen;
  logic                  sync_whole;
  logic                  frame_whole;

  assign update   = (step_r == STEP_UPDATE);
  assign bits_new = {symbol_r.decided && symbol_r.bit_value, bits_r[TPS_BITS-1:1]};

  always_comb begin
    run_new = '0;
    if (symbol_r.decided) begin
      run_new = (32'(run_r) == TPS_BITS) ? run_r : run_r + 1'b1;
    end
  end

  // s1 is the most significant bit of the sync word
  always_comb begin
    for (int i = 0; i < TPS_SYNC_W; i++) begin
      word[TPS_SYNC_W-1-i] = bits_new[TPS_BITS-TPS_SYNC_W+i];
    end
  end

  assign sync_whole  = (32'(run_new) >= TPS_SYNC_W);
  assign frame_whole = (32'(run_new) == TPS_BITS);
  assign sync_seen   = sync_whole && ((word == i_sync_word) || (word == ~i_sync_word));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bits_r <= '0;
      run_r  <= '0;
    end else if (update) begin
      bits_r <= bits_new;
      run_r  <= run_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame sync
  // ---------------------------------------------------------------------------
  frame_sync_e                 sync_r;
  frame_sync_e                 sync_nxt;
  logic        [          3:0] count_r;
  logic        [          3:0] count_nxt;
  logic        [SYM_IDX_W-1:0] index_nxt;
  logic        [          3:0] confirm_limit;
  logic        [          3:0] miss_limit;
  logic        [          3:0] run_limit;
  logic                        check_slot;

  assign confirm_limit = (i_confirm == '0) ? 4'd1 : i_confirm;
  assign miss_limit    = (i_miss == '0) ? 4'd1 : i_miss;
  assign run_limit     = (i_phase_run == '0) ? 4'd1 : i_phase_run;
  assign check_slot    = (sum_r == SUM_W'(SYNC_LAST)) && sync_whole;

  // count_r holds matches while checking and misses while held
  always_comb begin
    sync_nxt  = sync_r;
    count_nxt = count_r;
    index_nxt = SYM_IDX_W'(sum_r);
    unique case (sync_r)
      SYNC_HUNT: begin
        if (sync_seen) begin
          index_nxt = SYM_IDX_W'(SYNC_LAST);
          count_nxt = 4'd1;
          sync_nxt  = (confirm_limit == 4'd1) ? SYNC_HELD : SYNC_CHECK;
          if (confirm_limit == 4'd1) begin
            count_nxt = '0;
          end
        end
      end
      SYNC_CHECK: begin
        if (check_slot) begin
          if (!sync_seen) begin
            sync_nxt = SYNC_HUNT;
          end else if (count_r + 1'b1 >= confirm_limit) begin
            sync_nxt  = SYNC_HELD;
            count_nxt = '0;
          end else begin
            count_nxt = count_r + 1'b1;
          end
        end
      end
      default: begin
        if (check_slot) begin
          if (sync_seen) begin
            count_nxt = '0;
          end else if (count_r + 1'b1 >= miss_limit) begin
            sync_nxt  = SYNC_HUNT;
            count_nxt = '0;
          end else begin
            count_nxt = count_r + 1'b1;
          end
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sync_r  <= SYNC_HUNT;
      count_r <= '0;
      index_r <= '0;
    end else if (update) begin
      sync_r  <= sync_nxt;
      count_r <= count_nxt;
      index_r <= index_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame latch and status
  // ---------------------------------------------------------------------------
  logic                      held;
  logic                      frame_end;
  logic                      latch;
  logic       [         1:0] number;
  logic                      latched_last_r;
  logic                      superframe_r;
  logic       [         1:0] number_r;
  logic       [TPS_BITS-1:0] latched_r;
  logic                      pulse_r;
  logic                      mismatch_r;
  logic       [         3:0] mismatch_run_r;
  logic                      disagree;
  logic                      run_end;
  logic       [ COUNT_W-1:0] frames_r;
  frame_ref_t                frame_ref_r;

  assign held      = (sync_nxt == SYNC_HELD);
  assign frame_end = held && (index_nxt == SYM_IDX_W'(FRAME_LAST));
  assign latch     = frame_end && frame_whole;

  // Frame index against the pilot phase, in runs as the estimator counts them
  assign disagree  = held && symbol_r.pilot_phase_ok && (index_nxt[1:0] != symbol_r.pilot_phase);
  assign run_end   = (5'(mismatch_run_r) + 5'd1 >= 5'(run_limit));

  // Frame number s(p) s(p+1), s(p) first, from bits s1 to s67
  always_comb begin
    number = '0;
    for (int p = 1; p < TPS_BITS; p++) begin
      if (32'(i_frame_num_pos) == p) begin
        number = {bits_new[p-1], bits_new[p]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      latched_last_r <= 1'b0;
      superframe_r   <= 1'b0;
      number_r       <= '0;
      latched_r      <= '0;
      pulse_r        <= 1'b0;
      mismatch_r     <= 1'b0;
      mismatch_run_r <= '0;
      frames_r       <= '0;
      frame_ref_r    <= '0;
    end else begin
      pulse_r <= 1'b0;
      if (update) begin
        frame_ref_r.valid <= held;
        frame_ref_r.seq <= symbol_r.seq;
        frame_ref_r.idx <= index_nxt;
        mismatch_r <= disagree && run_end;
        if (!disagree) begin
          mismatch_run_r <= '0;
        end else if (!run_end) begin
          mismatch_run_r <= mismatch_run_r + 1'b1;
        end

        if (latch) begin
          latched_last_r <= 1'b1;
          superframe_r   <= latched_last_r && (number == number_r + 1'b1);
          number_r       <= number;
          latched_r      <= bits_new;
          pulse_r        <= 1'b1;
          frames_r       <= frames_r + 1'b1;
        end else if (!held || frame_end || !symbol_r.decided) begin
          latched_last_r <= 1'b0;
          superframe_r   <= 1'b0;
        end
      end
    end
  end

  assign o_frame_ref              = frame_ref_r;

  assign o_status.frame_sync      = frame_ref_r.valid;
  assign o_status.superframe_sync = superframe_r;
  assign o_status.frame_number    = number_r;
  assign o_status.phase_mismatch  = mismatch_r;
  assign o_status.frame_pulse     = pulse_r;
  assign o_status.bits            = latched_r;
  assign o_status.frame_count     = frames_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_one_symbol_at_a_time;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_symbol_valid |-> step_r == STEP_IDLE;
  endproperty
  a_one_symbol_at_a_time :
  assert property (p_one_symbol_at_a_time)
  else $error("cdm_tps_frame: symbol closed while the previous one is in progress");

  property p_index_in_frame;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) update |-> sum_r < SUM_W'(SYMBOLS_PER_FRAME);
  endproperty
  a_index_in_frame :
  assert property (p_index_in_frame)
  else $error("cdm_tps_frame: frame index out of range");

  property p_latch_in_sync;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) pulse_r |-> frame_ref_r.valid
        && (frame_ref_r.idx == SYM_IDX_W'(FRAME_LAST));
  endproperty
  a_latch_in_sync :
  assert property (p_latch_in_sync)
  else $error("cdm_tps_frame: bits latched outside frame sync or off the last symbol");
`endif

endmodule
