// =============================================================================
// cdm_tps_diff.sv : differential TPS decision, soft-combined over carriers
// =============================================================================

module cdm_tps_diff
  import cdm_pkg::*;
  import cdm_tps_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_tps_valid,
    input  tps_beat_t   i_tps,
    // Only mode, sequence and pilot phase are read
    // verilator lint_off UNUSEDSIGNAL
    input  desc_t       i_tps_desc,
    // verilator lint_on UNUSEDSIGNAL
    output logic        o_symbol_valid,
    output tps_symbol_t o_symbol
);

  function automatic logic [CELL_COUNT_W-1:0] cells_per_symbol(input mode_e mode);
    return (mode == MODE_8K) ? CELL_COUNT_W'(TPS_COUNT_8K) : CELL_COUNT_W'(TPS_COUNT_2K);
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol framing
  // ---------------------------------------------------------------------------
  logic                     take;
  logic                     open_r;
  logic  [CELL_COUNT_W-1:0] count_r;
  logic  [CELL_COUNT_W-1:0] index;
  mode_e                    beat_mode;
  mode_e                    cur_mode_r;
  logic  [       SEQ_W-1:0] cur_seq_r;
  logic                     cur_break_r;
  logic                     cur_phase_ok_r;
  logic  [             1:0] cur_phase_r;

  assign take      = i_tps_valid && (i_tps.first || open_r);
  assign index     = i_tps.first ? '0 : count_r;
  assign beat_mode = i_tps.first ? i_tps_desc.mode : cur_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      open_r  <= 1'b0;
      count_r <= '0;
    end else if (take) begin
      open_r  <= !i_tps.last;
      count_r <= (index == '1) ? index : index + 1'b1;
    end
  end

  // The descriptor is read when the symbol closes, 4 clocks after its last
  // beat and long before the next first beat.
  always_ff @(posedge i_clk) begin
    if (take && i_tps.first) begin
      cur_mode_r     <= i_tps_desc.mode;
      cur_seq_r      <= i_tps_desc.seq;
      cur_break_r    <= i_tps_desc.seq_break;
      cur_phase_ok_r <= i_tps_desc.pilot_phase_ok;
      cur_phase_r    <= i_tps_desc.sym_idx[1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Previous symbol's cells
  // ---------------------------------------------------------------------------
  // Every taken beat shifts in, so the cell one symbol back sits at the depth
  // of the mode's TPS carrier count.
  cplx_t cells_r  [TPS_COUNT_MAX];
  cplx_t previous;

  assign previous = (beat_mode == MODE_8K) ? cells_r[TPS_COUNT_8K-1] : cells_r[TPS_COUNT_2K-1];

  always_ff @(posedge i_clk) begin
    if (take) begin
      cells_r[0] <= i_tps.y;
      for (int i = 1; i < TPS_COUNT_MAX; i++) begin
        cells_r[i] <= cells_r[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Product pipeline
  // ---------------------------------------------------------------------------
  logic                        a_valid_r;
  logic                        a_first_r;
  logic                        a_last_r;
  logic                        a_whole_r;
  cplx_t                       a_cell_r;
  cplx_t                       a_previous_r;

  logic                        b_valid_r;
  logic                        b_first_r;
  logic                        b_last_r;
  logic                        b_whole_r;
  logic signed [PRODUCT_W-1:0] b_re_r;
  logic signed [PRODUCT_W-1:0] b_im_r;

  logic                        c_valid_r;
  logic                        c_first_r;
  logic                        c_last_r;
  logic                        c_whole_r;
  logic signed [   TERM_W-1:0] c_term_r;

  logic                        d_close_r;
  logic                        d_whole_r;
  logic signed [    ACC_W-1:0] d_acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      d_close_r <= 1'b0;
    end else begin
      a_valid_r <= take;
      b_valid_r <= a_valid_r;
      c_valid_r <= b_valid_r;
      d_close_r <= c_valid_r && c_last_r;
    end
  end

  // Re{Y_s(k) conj(Y_s-1(k))}, each product scaled before the sum
  always_ff @(posedge i_clk) begin
    if (take) begin
      a_first_r    <= i_tps.first;
      a_last_r     <= i_tps.last;
      a_whole_r    <= i_tps.last && (index == cells_per_symbol(beat_mode) - 1'b1);
      a_cell_r     <= i_tps.y;
      a_previous_r <= previous;
    end
    if (a_valid_r) begin
      b_first_r <= a_first_r;
      b_last_r  <= a_last_r;
      b_whole_r <= a_whole_r;
      b_re_r    <= a_cell_r.re * a_previous_r.re;
      b_im_r    <= a_cell_r.im * a_previous_r.im;
    end
    if (b_valid_r) begin
      c_first_r <= b_first_r;
      c_last_r  <= b_last_r;
      c_whole_r <= b_whole_r;
      c_term_r  <= TERM_W'(b_re_r >>> PRODUCT_SHIFT) + TERM_W'(b_im_r >>> PRODUCT_SHIFT);
    end
    if (c_valid_r) begin
      d_whole_r <= c_whole_r;
      d_acc_r   <= c_first_r ? ACC_W'(c_term_r) : d_acc_r + ACC_W'(c_term_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol close
  // ---------------------------------------------------------------------------
  logic              prev_exists_r;
  logic              prev_whole_r;
  mode_e             prev_mode_r;
  logic  [SEQ_W-1:0] prev_seq_r;
  logic              in_sequence;

  assign in_sequence = prev_exists_r && !cur_break_r && (cur_seq_r == prev_seq_r + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prev_exists_r  <= 1'b0;
      prev_whole_r   <= 1'b0;
      prev_mode_r    <= MODE_2K;
      prev_seq_r     <= '0;
      o_symbol_valid <= 1'b0;
      o_symbol       <= '0;
    end else begin
      o_symbol_valid <= d_close_r;
      if (d_close_r) begin
        prev_exists_r <= 1'b1;
        prev_whole_r <= d_whole_r;
        prev_mode_r <= cur_mode_r;
        prev_seq_r <= cur_seq_r;
        o_symbol.decided <= d_whole_r && prev_whole_r && in_sequence && (prev_mode_r == cur_mode_r);
        o_symbol.bit_value <= d_acc_r[ACC_W-1];
        o_symbol.seq <= cur_seq_r;
        o_symbol.step <= prev_exists_r ? cur_seq_r - prev_seq_r : SEQ_W'(1);
        o_symbol.pilot_phase_ok <= cur_phase_ok_r;
        o_symbol.pilot_phase <= cur_phase_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The symbol closes from the held descriptor before the next one is taken
  property p_beat_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_tps_valid |=> !i_tps_valid [* CARRIER_SLOT - 1];
  endproperty
  a_beat_spacing :
  assert property (p_beat_spacing)
  else $error("cdm_tps_diff: TPS cells closer than one carrier slot");

  property p_close_once;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_symbol_valid |=> !o_symbol_valid;
  endproperty
  a_close_once :
  assert property (p_close_once)
  else $error("cdm_tps_diff: symbol closed on two clocks in a row");

  property p_decided_whole;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_symbol_valid && o_symbol.decided
        |-> prev_whole_r && (o_symbol.step == SEQ_W'(1));
  endproperty
  a_decided_whole :
  assert property (p_decided_whole)
  else $error("cdm_tps_diff: decision across a sequence break");
`endif

endmodule
