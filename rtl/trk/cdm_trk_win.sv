// =============================================================================
// cdm_trk_win.sv : FFT window generator and descriptor stamp
// =============================================================================

module cdm_trk_win
  import cdm_pkg::*;
  import cdm_trk_pkg::*;
#(
    parameter int unsigned MOVE_W = 5
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_bb_valid,
    input  cplx_t                          i_bb_data,
    input  logic                           i_timing_valid,
    input  logic        [  BB_COUNT_W-1:0] i_timing_count,
    input  mode_e                          i_timing_mode,
    input  guard_e                         i_timing_guard,
    input  const_e                         i_constellation,
    input  rate_e                          i_rate,
    input  logic                           i_move_valid,
    input  logic signed [      MOVE_W-1:0] i_move,
    input  logic                           i_gain_step,
    input  logic        [GAIN_RATIO_W-1:0] i_gain_ratio,
    input  logic        [GAIN_RATIO_W-1:0] i_gain_inverse,
    output logic                           o_win_valid,
    output win_beat_t                      o_win,
    output desc_t                          o_win_desc,
    output logic                           o_win_end,
    output logic        [  FFT_ADDR_W-1:0] o_shift,
    output logic        [       SEQ_W-1:0] o_next_seq,
    output mode_e                          o_mode
);

  localparam int unsigned POS_W = FFT_ADDR_W + 1;
  localparam int unsigned PENDING_W = MOVE_W + 2;

  // ---------------------------------------------------------------------------
  // Baseband count
  // ---------------------------------------------------------------------------
  logic [BB_COUNT_W-1:0] bb_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bb_count_r <= '0;
    end else if (i_bb_valid) begin
      bb_count_r <= bb_count_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol geometry
  // ---------------------------------------------------------------------------
  mode_e              mode_r;
  guard_e             guard_r;
  logic   [POS_W-1:0] useful;
  logic   [POS_W-1:0] period;

  assign useful = (mode_r == MODE_8K) ? POS_W'(NU_8K) : POS_W'(NU_2K);
  assign period = useful + (useful >> (5 - 32'(guard_r)));

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------
  // The reported window start can lie in the past. Whole periods are added,
  // one per clock, until it lies at or after the next sample.
  win_state_e                   state_r;
  logic signed [BB_COUNT_W-1:0] ahead_r;
  logic                         aligned;
  logic        [     POS_W-1:0] symbol_pos_r;
  logic                         window_start;
  logic                         in_window;
  logic                         window_end;
  logic signed [ PENDING_W-1:0] pending_r;
  logic        [    MOVE_W-1:0] delay_r;
  logic        [FFT_ADDR_W-1:0] shift_r;
  logic        [FFT_ADDR_W-1:0] shift_mask;
  logic        [     POS_W-1:0] advance;

  assign aligned    = (state_r == WIN_ALIGN) && (ahead_r >= 0);
  assign window_end = i_bb_valid && (state_r == WIN_RUN) && (symbol_pos_r == useful);
  assign shift_mask = (mode_r == MODE_8K) ? FFT_ADDR_W'(NU_8K - 1) : FFT_ADDR_W'(NU_2K - 1);
  assign advance    = (pending_r < 0) ? POS_W'(-pending_r) : '0;

  // ---------------------------------------------------------------------------
  // Window moves
  // ---------------------------------------------------------------------------
  // A move is applied at the window end, in the guard. A move earlier skips
  // guard samples at once, a move later holds the position at the end of the
  // period for that many samples, and W follows by the opposite amount.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_timing_valid) begin
      pending_r <= '0;
      shift_r   <= '0;
    end else if (window_end) begin
      pending_r <= i_move_valid ? PENDING_W'(i_move) : '0;
      shift_r   <= (shift_r - FFT_ADDR_W'(pending_r)) & shift_mask;
    end else if (i_move_valid) begin
      pending_r <= pending_r + PENDING_W'(i_move);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r      <= WIN_IDLE;
      mode_r       <= MODE_2K;
      guard_r      <= GUARD_1_32;
      ahead_r      <= '0;
      symbol_pos_r <= '0;
    end else if (i_timing_valid) begin
      state_r <= WIN_ALIGN;
      mode_r  <= i_timing_mode;
      guard_r <= i_timing_guard;
      ahead_r <= $signed(i_timing_count - bb_count_r);
    end else if (state_r == WIN_ALIGN) begin
      if (i_bb_valid) begin
        if (aligned && ahead_r == 0) begin
          state_r      <= WIN_RUN;
          symbol_pos_r <= POS_W'(1);
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end else if (!aligned) begin
        ahead_r <= ahead_r + BB_COUNT_W'(period);
      end
    end else if (state_r == WIN_RUN && i_bb_valid) begin
      if (window_end) begin
        symbol_pos_r <= symbol_pos_r + 1'b1 + advance;
      end else if (symbol_pos_r != period - 1'b1) begin
        symbol_pos_r <= symbol_pos_r + 1'b1;
      end else if (delay_r == '0) begin
        symbol_pos_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_timing_valid) begin
      delay_r <= '0;
    end else if (window_end) begin
      delay_r <= (pending_r > 0) ? MOVE_W'(pending_r) : '0;
    end else if (i_bb_valid && state_r == WIN_RUN && symbol_pos_r == period - 1'b1 &&
                 delay_r != '0) begin
      delay_r <= delay_r - 1'b1;
    end
  end

  assign window_start = i_bb_valid && ((aligned && ahead_r == 0) ||
                                       (state_r == WIN_RUN && symbol_pos_r == '0));
  assign in_window    = i_bb_valid && (window_start ||
                                       (state_r == WIN_RUN && symbol_pos_r < useful &&
                                        symbol_pos_r != '0));

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  logic [       SEQ_W-1:0] seq_r;
  logic                    break_r;
  logic                    step_pending_r;
  logic [GAIN_RATIO_W-1:0] ratio_pending_r;
  logic [GAIN_RATIO_W-1:0] inverse_pending_r;

  // Gain events wait for the next window start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      step_pending_r    <= 1'b0;
      ratio_pending_r   <= '0;
      inverse_pending_r <= '0;
    end else begin
      if (i_gain_step) begin
        step_pending_r    <= 1'b1;
        ratio_pending_r   <= i_gain_ratio;
        inverse_pending_r <= i_gain_inverse;
      end else if (window_start) begin
        step_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      seq_r      <= '0;
      break_r    <= 1'b1;
      o_win_desc <= '0;
    end else begin
      if (i_timing_valid) begin
        break_r <= 1'b1;
      end else if (window_start) begin
        break_r <= 1'b0;
      end
      if (window_start) begin
        seq_r                     <= seq_r + 1'b1;
        o_win_desc.mode           <= mode_r;
        o_win_desc.guard          <= guard_r;
        o_win_desc.constellation  <= i_constellation;
        o_win_desc.rate           <= i_rate;
        o_win_desc.sym_idx        <= SYM_IDX_W'(seq_r[1:0]);
        o_win_desc.frame_sync     <= 1'b0;
        o_win_desc.pilot_phase_ok <= 1'b0;
        o_win_desc.seq            <= seq_r;
        o_win_desc.seq_break      <= break_r;
        o_win_desc.win_shift      <= shift_r;
        o_win_desc.est_valid      <= 1'b0;
        o_win_desc.gain_step      <= step_pending_r;
        o_win_desc.gain_ratio     <= step_pending_r ? ratio_pending_r : '0;
        o_win_desc.gain_inverse   <= step_pending_r ? inverse_pending_r : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window beats
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_win_valid <= 1'b0;
      o_win_end   <= 1'b0;
      o_win       <= '0;
    end else begin
      o_win_valid <= in_window && !i_timing_valid;
      o_win_end   <= window_end && !i_timing_valid;
      if (in_window) begin
        o_win.first <= window_start;
        o_win.data  <= i_bb_data;
      end
    end
  end

  assign o_mode     = mode_r;
  assign o_shift    = shift_r;
  assign o_next_seq = seq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_sample_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_bb_valid |=> !i_bb_valid;
  endproperty
  a_sample_spacing :
  assert property (p_sample_spacing)
  else $error("cdm_trk_win: baseband samples on consecutive clocks");

  property p_position_in_period;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) symbol_pos_r < period;
  endproperty
  a_position_in_period :
  assert property (p_position_in_period)
  else $error("cdm_trk_win: symbol position outside its period");

  property p_move_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) window_end |-> (pending_r >= -$signed(
        PENDING_W'((period - useful) >> 1)
    )) && (pending_r <= $signed(
        PENDING_W'((period - useful) >> 1)
    ));
  endproperty
  a_move_range :
  assert property (p_move_range)
  else $error("cdm_trk_win: window move beyond half the guard");
`endif

endmodule
