// =============================================================================
// cdm_eqm_csi.sv : |H| estimate normalized to the last symbol's mean
// =============================================================================

module cdm_eqm_csi
  import cdm_pkg::*;
  import cdm_eqm_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_valid,
    input  logic                i_first,
    input  logic                i_last,
    input  logic                i_data,
    input  logic [SAMPLE_W-1:0] i_large,
    input  logic [SAMPLE_W-1:0] i_small,
    output logic [   CSI_W-1:0] o_csi
);

  // ---------------------------------------------------------------------------
  // Magnitude from tangent lines
  // ---------------------------------------------------------------------------
  // |H| ~ max over j of (c_j L + s_j S) with tangents at 0, 15, 30 and 45
  // degrees, scaled by 2 / (1 + cos 7.5 deg) so the error is within +-0.43 %.
  localparam logic [15:0] LINE_LARGE[LINES] = '{16'd32909, 16'd31787, 16'd28500, 16'd23270};
  localparam logic [15:0] LINE_SMALL[LINES] = '{16'd0, 16'd8517, 16'd16454, 16'd23270};
  localparam int unsigned LINE_FRAC = 15;
  localparam int unsigned CSI_SHIFT_BASE = FACTOR_DROP + 6;  // 64 at the mean

  logic [      3:0] valid_r;
  logic [      3:0] first_r;
  logic [      3:0] last_r;
  logic [      3:0] data_r;
  logic [     31:0] large_term_r[LINES];
  logic [     31:0] small_term_r[LINES];
  logic [     32:0] line_r      [LINES];
  logic [     32:0] best_r      [    2];
  logic [MAG_W-1:0] mag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= {first_r[2:0], i_first};
    last_r  <= {last_r[2:0], i_last};
    data_r  <= {data_r[2:0], i_data};
    for (int line = 0; line < LINES; line++) begin
      large_term_r[line] <= i_large * LINE_LARGE[line];
      small_term_r[line] <= i_small * LINE_SMALL[line];
      line_r[line]       <= 33'(large_term_r[line]) + 33'(small_term_r[line]);
    end
    best_r[0] <= (line_r[1] > line_r[0]) ? line_r[1] : line_r[0];
    best_r[1] <= (line_r[3] > line_r[2]) ? line_r[3] : line_r[2];
    mag_r     <= MAG_W'(((best_r[1] > best_r[0]) ? best_r[1] : best_r[0]) >> LINE_FRAC);
  end

  // ---------------------------------------------------------------------------
  // Mean over the data cells of a symbol
  // ---------------------------------------------------------------------------
  logic                          mag_valid;
  logic [             SUM_W-1:0] sum_r;
  logic [       DATA_CELL_W-1:0] count_r;
  logic                          close_r;
  logic                          mean_ready;
  logic [            MANT_W-1:0] mean_mant;
  logic [           SHIFT_W-1:0] mean_shift;
  logic [       DATA_CELL_W-1:0] mean_count;
  logic                          mean_nonzero;
  logic                          factor_nonzero_r;
  logic [DATA_CELL_W+MANT_W-1:0] factor_wide_r;
  logic [           SHIFT_W-1:0] factor_shift_r;
  logic                          factor_ready_r;
  logic [            MANT_W-1:0] pending_factor_r;
  logic [           SHIFT_W-1:0] pending_shift_r;
  logic                          pending_valid_r;

  assign mag_valid = valid_r[3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sum_r   <= '0;
      count_r <= '0;
      close_r <= 1'b0;
    end else begin
      close_r <= mag_valid && last_r[3];
      if (mag_valid) begin
        sum_r   <= (first_r[3] ? '0 : sum_r) + (data_r[3] ? SUM_W'(mag_r) : '0);
        count_r <= (first_r[3] ? '0 : count_r) + DATA_CELL_W'(data_r[3]);
      end
    end
  end

  cdm_recip #(
      .USER_W(DATA_CELL_W + 1)
  ) u_mean_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(close_r),
      .i_value(sum_r),
      .i_user ({sum_r != '0, count_r}),
      .o_valid(mean_ready),
      .o_mant (mean_mant),
      .o_shift(mean_shift),
      .o_user ({mean_nonzero, mean_count})
  );

  // 64 |H| count / sum = |H| (count m >> 13) 2^(19 - shift)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      factor_ready_r   <= 1'b0;
      pending_valid_r  <= 1'b0;
      pending_factor_r <= '0;
      pending_shift_r  <= '0;
    end else begin
      factor_ready_r <= mean_ready;
      if (factor_ready_r) begin
        pending_valid_r  <= factor_nonzero_r;
        pending_factor_r <= MANT_W'(factor_wide_r >> FACTOR_DROP);
        pending_shift_r  <= factor_shift_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mean_ready) begin
      factor_wide_r    <= mean_count * mean_mant;
      factor_shift_r   <= mean_shift;
      factor_nonzero_r <= mean_nonzero && (mean_count != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // CSI
  // ---------------------------------------------------------------------------
  // A symbol takes the factor at its first cell, so every cell of it uses
  // the mean of the symbol before. With no mean, or a zero mean, the CSI is
  // CSI_UNIT.
  logic                      applied_valid_r;
  logic        [ MANT_W-1:0] applied_factor_r;
  logic        [SHIFT_W-1:0] applied_shift_r;
  logic        [       31:0] scaled_r;
  logic                      unit_r;
  logic signed [  SHIFT_W:0] drop_r;
  logic        [       32:0] halves_r;
  logic        [       32:0] rounded;
  logic                      saturate_r;
  logic                      unit_out_r;
  logic                      take;

  // The factor is taken one clock before the first cell reaches the
  // multiplier, so the multiplier input comes straight from a register.
  assign take = valid_r[2] && first_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      applied_valid_r  <= 1'b0;
      applied_factor_r <= '0;
      applied_shift_r  <= '0;
    end else if (take) begin
      applied_valid_r  <= pending_valid_r;
      applied_factor_r <= pending_factor_r;
      applied_shift_r  <= pending_shift_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scaled_r <= mag_r * applied_factor_r;
    unit_r   <= !applied_valid_r;
    drop_r   <= $signed({1'b0, applied_shift_r}) - (SHIFT_W + 1)'(CSI_SHIFT_BASE);
  end

  // Shift to one fraction bit, then round and saturate in the next stage
  always_ff @(posedge i_clk) begin
    unit_out_r <= unit_r;
    saturate_r <= (drop_r < 0) && (scaled_r != '0);
    if (drop_r <= 0) begin
      halves_r <= {scaled_r, 1'b0};
    end else begin
      halves_r <= 33'({scaled_r, 1'b0} >> drop_r);
    end
  end

  assign rounded = (halves_r + 33'(1)) >> 1;

  always_ff @(posedge i_clk) begin
    if (unit_out_r) begin
      o_csi <= CSI_W'(CSI_UNIT);
    end else if (saturate_r || rounded > 33'(2 ** CSI_W - 1)) begin
      o_csi <= '1;
    end else begin
      o_csi <= CSI_W'(rounded);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_mean_before_next;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      mag_valid && first_r[3] |-> !close_r && !mean_ready && !factor_ready_r;
  endproperty
  a_mean_before_next :
  assert property (p_mean_before_next)
  else $error("cdm_eqm_csi: symbol started before the last mean was ready");

  property p_mean_before_take;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) take |-> !mean_ready && !factor_ready_r;
  endproperty
  a_mean_before_take :
  assert property (p_mean_before_take)
  else $error("cdm_eqm_csi: factor taken while the last mean was still in progress");
`endif

endmodule
