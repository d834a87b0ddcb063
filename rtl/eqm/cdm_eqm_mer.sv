// =============================================================================
// cdm_eqm_mer.sv : decisions, per-symbol MER, average and noise variance
// =============================================================================

module cdm_eqm_mer
  import cdm_pkg::*;
  import cdm_eqm_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The carrier index and the mode are not needed here.
    input  meas_beat_t                  i_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  cplx_t                       i_z,
    input  logic        [    CSI_W-1:0] i_csi,
    input  logic        [          3:0] i_avg_log2,
    input  logic                        i_decision_corr,
    input  logic signed [         15:0] i_corr_qpsk,
    input  logic signed [         15:0] i_corr_16qam,
    input  logic signed [         15:0] i_corr_64qam,
    input  set_words_t                  i_est_noise_db,
    input  set_words_t                  i_est_noise_scale,
    output logic                        o_term_valid,
    output meas_beat_t                  o_term_beat,
    output logic        [CAR_SUM_W-1:0] o_term,
    output logic                        o_db_req,
    output logic        [AVG_SUM_W-1:0] o_db_num,
    output logic        [AVG_SUM_W-1:0] o_db_den,
    output db_tag_e                     o_db_tag,
    input  logic                        i_db_grant,
    input  logic                        i_db_valid,
    input  db_tag_e                     i_db_tag,
    input  logic        [ MER_DB_W-1:0] i_db_value,
    output logic                        o_symbol_valid,
    output logic        [ MER_DB_W-1:0] o_symbol_db,
    output logic                        o_average_valid,
    output logic        [ MER_DB_W-1:0] o_average_db,
    output logic        [         31:0] o_signal_sum,
    output logic        [         31:0] o_error_sum,
    output logic        [         31:0] o_noise_var
);

  localparam int unsigned STAGES = 10;
  localparam int unsigned HALF_W = MER_SUM_W / 2;
  localparam int unsigned AVG_HALF_W = AVG_SUM_W / 2;
  localparam int unsigned READOUT_DROP = 12;
  localparam int unsigned POS_W = 6;
  localparam int unsigned LOW_W = 8;  // low part of d in the split products
  localparam int unsigned PART_W = SAMPLE_W + LOW_W + 2;
  localparam int unsigned HD_W = SAMPLE_W + 2 * LOW_W + 3;

  // verilog_format: off
  localparam int signed LEVEL_QPSK     = 2896;
  localparam int signed LEVEL_16QAM[2] = '{1295, 3886};
  localparam int signed LEVEL_64QAM[4] = '{632, 1896, 3160, 4424};
  localparam int signed EDGE_16QAM     = 2591;
  localparam int signed EDGE_64QAM[3]  = '{1265, 2529, 3793};
  // verilog_format: on

  // The value is compared with the thresholds of both signs, so the decision
  // is a set of constant compares and a choice of constants with no adder.
  function automatic sample_t decide(input sample_t value, input const_e constellation);
    logic    negative;
    sample_t level;
    negative = value[SAMPLE_W-1];
    level    = negative ? sample_t'(-LEVEL_QPSK) : sample_t'(LEVEL_QPSK);
    if (constellation == CONST_16QAM) begin
      if (negative) begin
        level = (value <= sample_t'(-EDGE_16QAM)) ? sample_t'(-LEVEL_16QAM[1])
                                                  : sample_t'(-LEVEL_16QAM[0]);
      end else begin
        level = (value >= sample_t'(EDGE_16QAM)) ? sample_t'(LEVEL_16QAM[1])
                                                 : sample_t'(LEVEL_16QAM[0]);
      end
    end else if (constellation == CONST_64QAM) begin
      level = negative ? sample_t'(-LEVEL_64QAM[0]) : sample_t'(LEVEL_64QAM[0]);
      for (int step = 0; step < 3; step++) begin
        if (negative && value <= sample_t'(-EDGE_64QAM[step])) begin
          level = sample_t'(-LEVEL_64QAM[step+1]);
        end else if (!negative && value >= sample_t'(EDGE_64QAM[step])) begin
          level = sample_t'(LEVEL_64QAM[step+1]);
        end
      end
    end
    return level;
  endfunction

  function automatic sample_t saturate(input logic signed [SAMPLE_W+1:0] value);
    if (value > (SAMPLE_W + 2)'(2 ** (SAMPLE_W - 1) - 1)) begin
      return sample_t'(2 ** (SAMPLE_W - 1) - 1);
    end else if (value < -(SAMPLE_W + 2)'(2 ** (SAMPLE_W - 1))) begin
      return sample_t'(-(2 ** (SAMPLE_W - 1)));
    end
    return sample_t'(value);
  endfunction

  function automatic logic [31:0] readout(input logic [MER_SUM_W-1:0] sum);
    if ((sum >> READOUT_DROP) > MER_SUM_W'(32'hFFFF_FFFF)) begin
      return 32'hFFFF_FFFF;
    end
    return 32'(sum >> READOUT_DROP);
  endfunction

  function automatic logic [MER_DB_W-1:0] saturate_db(input logic signed [MER_DB_W+1:0] value);
    if (value > (MER_DB_W + 2)'(DB_MAX)) begin
      return MER_DB_W'(DB_MAX);
    end else if (value < -(MER_DB_W + 2)'(DB_MAX)) begin
      return MER_DB_W'(-DB_MAX);
    end
    return MER_DB_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Cell flags along the stages
  // ---------------------------------------------------------------------------
  // Stage s holds the cell s clocks after z. The beat is copied at z and the
  // copy serves the later stages, so the next estimate may arrive at any time
  // after z.
  meas_beat_t               cell_r;
  logic       [   STAGES:1] valid_r;
  logic       [        9:1] first_r;
  logic       [   STAGES:1] last_r;
  logic       [        8:1] count_r;
  logic       [CLASS_W-1:0] class_r    [8:1];
  logic       [CLASS_W-1:0] cell_class;

  always_comb begin
    cell_class = '0;
    for (int edge_index = 0; edge_index < CLASSES - 1; edge_index++) begin
      if (i_csi >= CLASS_EDGE[edge_index]) begin
        cell_class = CLASS_W'(edge_index + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      cell_r <= i_beat;
    end
    first_r <= {first_r[8:1], i_beat.first};
    last_r <= {last_r[STAGES-1:1], i_beat.last};
    count_r <= {count_r[7:1], i_beat.cell_type == CELL_DATA && i_beat.est_valid};
    class_r[1] <= cell_class;
    for (int stage = 2; stage <= 8; stage++) begin
      class_r[stage] <= class_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 to 5: decision, error of z, H times d
  // ---------------------------------------------------------------------------
  // Each product H d is split at bit 8 of d and put together in stage 4, so
  // no stage holds a full 16 x 16 multiply. Stage 4 keeps one bit below the
  // unit and stage 5 rounds it away.
  cplx_t                       z_r;
  cplx_t                       decided_r;
  cplx_t                       error_z_r;
  logic signed [   PART_W-1:0] high_rr_r;
  logic signed [   PART_W-1:0] high_ii_r;
  logic signed [   PART_W-1:0] high_ri_r;
  logic signed [   PART_W-1:0] high_ir_r;
  logic signed [   PART_W-1:0] low_rr_r;
  logic signed [   PART_W-1:0] low_ii_r;
  logic signed [   PART_W-1:0] low_ri_r;
  logic signed [   PART_W-1:0] low_ir_r;
  logic        [         31:0] square_re_r;
  logic        [         31:0] square_im_r;
  logic signed [     PART_W:0] high_re_r;
  logic signed [     PART_W:0] high_im_r;
  logic signed [     PART_W:0] low_re_r;
  logic signed [     PART_W:0] low_im_r;
  logic        [         31:0] power_z_r;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bits above the rounding point are kept.
  logic signed [     HD_W-1:0] hd_half_re_r;
  logic signed [     HD_W-1:0] hd_half_im_r;
  // verilator lint_on UNUSEDSIGNAL
  logic        [CAR_SUM_W-1:0] term_r;
  cplx_t                       reference_r;

  function automatic logic signed [PART_W-1:0] high_part(
      input sample_t h, input logic signed [SAMPLE_W-LOW_W-1:0] high);
    return PART_W'(h * high);
  endfunction

  function automatic logic signed [PART_W-1:0] low_part(input sample_t h,
                                                        input logic [LOW_W-1:0] low);
    return PART_W'(h * $signed({1'b0, low}));
  endfunction

  always_ff @(posedge i_clk) begin
    z_r.re         <= i_z.re;
    z_r.im         <= i_z.im;
    decided_r.re   <= decide(i_z.re, i_beat.constellation);
    decided_r.im   <= decide(i_z.im, i_beat.constellation);

    error_z_r.re   <= saturate((SAMPLE_W + 2)'(z_r.re) - (SAMPLE_W + 2)'(decided_r.re));
    error_z_r.im   <= saturate((SAMPLE_W + 2)'(z_r.im) - (SAMPLE_W + 2)'(decided_r.im));
    high_rr_r      <= high_part(cell_r.h.re, decided_r.re[SAMPLE_W-1:LOW_W]);
    high_ii_r      <= high_part(cell_r.h.im, decided_r.im[SAMPLE_W-1:LOW_W]);
    high_ri_r      <= high_part(cell_r.h.re, decided_r.im[SAMPLE_W-1:LOW_W]);
    high_ir_r      <= high_part(cell_r.h.im, decided_r.re[SAMPLE_W-1:LOW_W]);
    low_rr_r       <= low_part(cell_r.h.re, decided_r.re[LOW_W-1:0]);
    low_ii_r       <= low_part(cell_r.h.im, decided_r.im[LOW_W-1:0]);
    low_ri_r       <= low_part(cell_r.h.re, decided_r.im[LOW_W-1:0]);
    low_ir_r       <= low_part(cell_r.h.im, decided_r.re[LOW_W-1:0]);

    square_re_r    <= 32'(error_z_r.re * error_z_r.re);
    square_im_r    <= 32'(error_z_r.im * error_z_r.im);
    high_re_r      <= (PART_W + 1)'(high_rr_r) - (PART_W + 1)'(high_ii_r);
    high_im_r      <= (PART_W + 1)'(high_ri_r) + (PART_W + 1)'(high_ir_r);
    low_re_r       <= (PART_W + 1)'(low_rr_r) - (PART_W + 1)'(low_ii_r);
    low_im_r       <= (PART_W + 1)'(low_ri_r) + (PART_W + 1)'(low_ir_r);

    power_z_r      <= square_re_r + square_im_r;
    hd_half_re_r   <= ((HD_W'(high_re_r) <<< LOW_W) + HD_W'(low_re_r)) >>> (CELL_UNIT_LOG2 - 1);
    hd_half_im_r   <= ((HD_W'(high_im_r) <<< LOW_W) + HD_W'(low_im_r)) >>> (CELL_UNIT_LOG2 - 1);

    term_r         <= CAR_SUM_W'((power_z_r + 32'd2) >> 2);
    reference_r.re <= saturate((SAMPLE_W + 2)'((hd_half_re_r + HD_W'(1)) >>> 1));
    reference_r.im <= saturate((SAMPLE_W + 2)'((hd_half_im_r + HD_W'(1)) >>> 1));
  end

  assign o_term_valid = valid_r[TERM_DELAY];
  assign o_term_beat  = cell_r;
  assign o_term       = term_r;

  // ---------------------------------------------------------------------------
  // Stages 6 to 8: signal and error power of the cell
  // ---------------------------------------------------------------------------
  cplx_t        error_y_r;
  cplx_t        reference_d_r;
  logic  [31:0] ref_re_sq_r;
  logic  [31:0] ref_im_sq_r;
  logic  [31:0] err_re_sq_r;
  logic  [31:0] err_im_sq_r;
  logic  [31:0] signal_r;
  logic  [31:0] error_r;

  always_ff @(posedge i_clk) begin
    error_y_r.re  <= saturate((SAMPLE_W + 2)'(cell_r.y.re) - (SAMPLE_W + 2)'(reference_r.re));
    error_y_r.im  <= saturate((SAMPLE_W + 2)'(cell_r.y.im) - (SAMPLE_W + 2)'(reference_r.im));
    reference_d_r <= reference_r;

    ref_re_sq_r   <= 32'(reference_d_r.re * reference_d_r.re);
    ref_im_sq_r   <= 32'(reference_d_r.im * reference_d_r.im);
    err_re_sq_r   <= 32'(error_y_r.re * error_y_r.re);
    err_im_sq_r   <= 32'(error_y_r.im * error_y_r.im);

    signal_r      <= ref_re_sq_r + ref_im_sq_r;
    error_r       <= err_re_sq_r + err_im_sq_r;
  end

  // ---------------------------------------------------------------------------
  // Stages 9 and 10: symbol sums, added in two halves
  // ---------------------------------------------------------------------------
  logic [       HALF_W-1:0] signal_lo_r;
  logic [       HALF_W-1:0] signal_hi_r;
  logic [       HALF_W-1:0] error_lo_r;
  logic [       HALF_W-1:0] error_hi_r;
  logic                     signal_carry_r;
  logic                     error_carry_r;
  logic [TERM_W-HALF_W-1:0] signal_top_r;
  logic [TERM_W-HALF_W-1:0] error_top_r;
  logic [      CELLS_W-1:0] cells_r;
  logic [       HALF_W-1:0] signal_add;
  logic [       HALF_W-1:0] error_add;

  assign signal_add = count_r[8] ? HALF_W'(signal_r) : '0;
  assign error_add  = count_r[8] ? HALF_W'(error_r) : '0;

  always_ff @(posedge i_clk) begin
    if (valid_r[8]) begin
      {signal_carry_r, signal_lo_r} <= (first_r[8] ? (HALF_W + 1)'(0) : (HALF_W + 1)'(signal_lo_r))
          + (HALF_W + 1)'(signal_add);
      {error_carry_r, error_lo_r} <= (first_r[8] ? (HALF_W + 1)'(0) : (HALF_W + 1)'(error_lo_r))
          + (HALF_W + 1)'(error_add);
      signal_top_r <= count_r[8] ? signal_r[TERM_W-1:HALF_W] : '0;
      error_top_r <= count_r[8] ? error_r[TERM_W-1:HALF_W] : '0;
      cells_r <= (first_r[8] ? '0 : cells_r) + CELLS_W'(count_r[8]);
    end
    if (valid_r[9]) begin
      signal_hi_r <= (first_r[9] ? '0 : signal_hi_r) + HALF_W'(signal_top_r) + HALF_W'(signal_carry_r);
      error_hi_r <= (first_r[9] ? '0 : error_hi_r) + HALF_W'(error_top_r) + HALF_W'(error_carry_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol end and averaging window
  // ---------------------------------------------------------------------------
  logic        [            2:0] end_r;
  logic        [  MER_SUM_W-1:0] symbol_signal_r;
  logic        [  MER_SUM_W-1:0] symbol_error_r;
  logic        [    CELLS_W-1:0] symbol_cells_r;
  const_e                        symbol_const_r;
  logic        [            1:0] symbol_set_r;
  logic        [ AVG_HALF_W-1:0] avg_signal_lo_r;
  logic        [ AVG_HALF_W-1:0] avg_signal_hi_r;
  logic        [ AVG_HALF_W-1:0] avg_error_lo_r;
  logic        [ AVG_HALF_W-1:0] avg_error_hi_r;
  logic                          avg_signal_carry_r;
  logic                          avg_error_carry_r;
  logic        [AVG_CELLS_W-1:0] avg_cells_r;
  logic        [ AVG_MAX_LOG2:0] avg_symbols_r;
  logic        [  AVG_SUM_W-1:0] window_signal_r;
  logic        [  AVG_SUM_W-1:0] window_error_r;
  logic        [AVG_CELLS_W-1:0] window_cells_r;
  const_e                        window_const_r;
  logic        [            1:0] window_set_r;
  logic        [ AVG_MAX_LOG2:0] avg_target;
  logic                          window_full;
  logic                          symbol_pending_r;
  logic                          average_pending_r;
  logic                          noise_go_r;
  logic                          class_req;
  logic        [  AVG_SUM_W-1:0] class_num;
  logic        [  AVG_SUM_W-1:0] class_den;
  logic                          class_symbol_done;
  logic        [  AVG_SUM_W-1:0] class_symbol_num;
  logic        [  AVG_SUM_W-1:0] class_symbol_den;
  logic                          class_window_done;
  logic        [  AVG_SUM_W-1:0] class_window_num;
  logic        [  AVG_SUM_W-1:0] class_window_den;
  logic        [CLASS_ACC_W-1:0] class_window_error;
  logic signed [            7:0] class_window_error_exp;
  logic                          window_end;

  assign avg_target  = (i_avg_log2 > 4'(AVG_MAX_LOG2)) ? (AVG_MAX_LOG2 + 1)'(2 ** AVG_MAX_LOG2)
                                                       : (AVG_MAX_LOG2 + 1)'(1) << i_avg_log2;
  assign window_full = avg_symbols_r >= avg_target;
  assign window_end = end_r[2] && window_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      end_r              <= '0;
      avg_signal_lo_r    <= '0;
      avg_signal_hi_r    <= '0;
      avg_error_lo_r     <= '0;
      avg_error_hi_r     <= '0;
      avg_signal_carry_r <= 1'b0;
      avg_error_carry_r  <= 1'b0;
      avg_cells_r        <= '0;
      avg_symbols_r      <= '0;
      noise_go_r         <= 1'b0;
      o_signal_sum       <= '0;
      o_error_sum        <= '0;
    end else begin
      end_r[0]   <= valid_r[10] && last_r[10] && cells_r != '0;
      end_r[2:1] <= end_r[1:0];
      noise_go_r <= 1'b0;

      if (end_r[0]) begin
        o_signal_sum <= readout(symbol_signal_r);
        o_error_sum <= readout(symbol_error_r);
        {avg_signal_carry_r, avg_signal_lo_r} <= (AVG_HALF_W + 1)'(avg_signal_lo_r)
            + (AVG_HALF_W + 1)'(symbol_signal_r[AVG_HALF_W-1:0]);
        {avg_error_carry_r, avg_error_lo_r} <= (AVG_HALF_W + 1)'(avg_error_lo_r)
            + (AVG_HALF_W + 1)'(symbol_error_r[AVG_HALF_W-1:0]);
        avg_cells_r <= avg_cells_r + AVG_CELLS_W'(symbol_cells_r);
      end
      if (end_r[1]) begin
        avg_signal_hi_r <= avg_signal_hi_r + AVG_HALF_W'(symbol_signal_r[MER_SUM_W-1:AVG_HALF_W])
            + AVG_HALF_W'(avg_signal_carry_r);
        avg_error_hi_r <= avg_error_hi_r + AVG_HALF_W'(symbol_error_r[MER_SUM_W-1:AVG_HALF_W])
            + AVG_HALF_W'(avg_error_carry_r);
        avg_symbols_r <= avg_symbols_r + 1'b1;
      end
      if (window_end) begin
        avg_signal_lo_r <= '0;
        avg_signal_hi_r <= '0;
        avg_error_lo_r  <= '0;
        avg_error_hi_r  <= '0;
        avg_cells_r     <= '0;
        avg_symbols_r   <= '0;
      end
      if (class_window_done) begin
        noise_go_r <= 1'b1;
      end
    end
  end

  // Symbol sums are only read after the symbol's last cell has settled
  always_ff @(posedge i_clk) begin
    if (valid_r[10] && last_r[10]) begin
      symbol_signal_r <= {signal_hi_r, signal_lo_r};
      symbol_error_r  <= {error_hi_r, error_lo_r};
      symbol_cells_r  <= cells_r;
      symbol_const_r  <= cell_r.constellation;
      symbol_set_r    <= cell_r.interp_set;
    end
    if (window_end) begin
      window_signal_r <= {avg_signal_hi_r, avg_signal_lo_r};
      window_error_r  <= {avg_error_hi_r, avg_error_lo_r};
      window_cells_r  <= avg_cells_r;
      window_const_r  <= symbol_const_r;
      window_set_r    <= symbol_set_r;
    end
  end

  // ---------------------------------------------------------------------------
  // CSI classes
  // ---------------------------------------------------------------------------
  cdm_eqm_class u_class (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_add             (valid_r[8]),
      .i_first           (first_r[8]),
      .i_counted         (count_r[8]),
      .i_class           (class_r[8]),
      .i_signal          (signal_r),
      .i_error           (error_r),
      .i_symbol_end      (end_r[0]),
      .i_symbol_signal   (symbol_signal_r),
      .i_symbol_error    (symbol_error_r),
      .i_symbol_const    (symbol_const_r),
      .i_window_end      (window_end),
      .i_window_signal   ({avg_signal_hi_r, avg_signal_lo_r}),
      .i_window_error    ({avg_error_hi_r, avg_error_lo_r}),
      .i_decision_corr   (i_decision_corr),
      .o_db_req          (class_req),
      .o_db_num          (class_num),
      .o_db_den          (class_den),
      .i_db_grant        (i_db_grant && !symbol_pending_r && !average_pending_r),
      .i_db_valid        (i_db_valid && i_db_tag == DB_CLASS),
      .i_db_value        (i_db_value),
      .o_symbol_done     (class_symbol_done),
      .o_symbol_num      (class_symbol_num),
      .o_symbol_den      (class_symbol_den),
      .o_window_done     (class_window_done),
      .o_window_num      (class_window_num),
      .o_window_den      (class_window_den),
      .o_window_error    (class_window_error),
      .o_window_error_exp(class_window_error_exp)
  );

  // ---------------------------------------------------------------------------
  // dB requests
  // ---------------------------------------------------------------------------
  // With the decision bias off the readouts take the totals, which keep the
  // full precision of the dB path.
  always_comb begin
    o_db_req = symbol_pending_r || average_pending_r || class_req;
    o_db_tag = DB_CLASS;
    o_db_num = class_num;
    o_db_den = class_den;
    if (symbol_pending_r) begin
      o_db_tag = DB_SYMBOL;
      o_db_num = i_decision_corr ? class_symbol_num : AVG_SUM_W'(symbol_signal_r);
      o_db_den = i_decision_corr ? class_symbol_den : AVG_SUM_W'(symbol_error_r);
    end else if (average_pending_r) begin
      o_db_tag = DB_AVERAGE;
      o_db_num = i_decision_corr ? class_window_num : window_signal_r;
      o_db_den = i_decision_corr ? class_window_den : window_error_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      symbol_pending_r  <= 1'b0;
      average_pending_r <= 1'b0;
    end else begin
      if (class_symbol_done) begin
        symbol_pending_r <= 1'b1;
      end else if (i_db_grant && symbol_pending_r) begin
        symbol_pending_r <= 1'b0;
      end
      if (class_window_done) begin
        average_pending_r <= 1'b1;
      end else if (i_db_grant && !symbol_pending_r) begin
        average_pending_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results: dB value, correction added, limit
  // ---------------------------------------------------------------------------
  // The correction register and the estimate noise correction of the set are
  // summed beside the dB value, so the correction stage holds one add.
  localparam int unsigned RESULT_STAGES = 2;

  logic        [RESULT_STAGES-1:0] result_valid_r;
  db_tag_e                         result_tag_r      [RESULT_STAGES];
  const_e                          result_const;
  logic        [              1:0] result_set;
  logic signed [     MER_DB_W-1:0] result_raw_r;
  logic signed [             15:0] result_correction;
  logic signed [       MER_DB_W:0] result_offset_r;
  logic signed [     MER_DB_W+1:0] result_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      result_valid_r <= '0;
    end else begin
      result_valid_r <= {
        result_valid_r[RESULT_STAGES-2:0],
        i_db_valid && (i_db_tag == DB_SYMBOL || i_db_tag == DB_AVERAGE)
      };
    end
  end

  assign result_const = (i_db_tag == DB_SYMBOL) ? symbol_const_r : window_const_r;
  assign result_set   = (i_db_tag == DB_SYMBOL) ? symbol_set_r : window_set_r;

  always_comb begin
    case (result_const)
      CONST_16QAM: result_correction = i_corr_16qam;
      CONST_64QAM: result_correction = i_corr_64qam;
      default:     result_correction = i_corr_qpsk;
    endcase
  end

  always_ff @(posedge i_clk) begin
    result_tag_r[0] <= i_db_tag;
    result_tag_r[1] <= result_tag_r[0];
    result_raw_r <= i_db_value;
    result_offset_r <= (MER_DB_W + 1)'(result_correction) + (MER_DB_W + 1)'($signed(
        i_est_noise_db[result_set]
    ));

    result_sum_r <= (MER_DB_W + 2)'(result_raw_r) + (MER_DB_W + 2)'(result_offset_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_symbol_valid  <= 1'b0;
      o_symbol_db     <= '0;
      o_average_valid <= 1'b0;
      o_average_db    <= '0;
    end else if (result_valid_r[RESULT_STAGES-1]) begin
      if (result_tag_r[RESULT_STAGES-1] == DB_SYMBOL) begin
        o_symbol_valid <= 1'b1;
        o_symbol_db    <= saturate_db(result_sum_r);
      end else begin
        o_average_valid <= 1'b1;
        o_average_db    <= saturate_db(result_sum_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Noise variance: error sum times the reciprocal of the cell count and the
  // factor of the window's set
  // ---------------------------------------------------------------------------
  logic                        recip_valid;
  logic        [         15:0] recip_mant;
  logic        [          5:0] recip_shift;
  logic        [    POS_W-1:0] noise_position;
  logic        [    POS_W-1:0] noise_position_r;
  logic        [         15:0] noise_mant_r;
  // verilator lint_off UNUSEDSIGNAL
  logic        [AVG_SUM_W-1:0] noise_normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic        [         31:0] noise_product_r;
  logic        [         15:0] noise_factor_r;
  logic        [         31:0] noise_part_hi_r;
  logic        [         15:0] noise_part_lo_r;
  logic        [         31:0] noise_scaled_r;
  logic signed [          7:0] noise_right_r;
  logic signed [          7:0] noise_right_d_r  [2];
  logic        [         33:0] noise_rounded_r;
  logic        [          5:0] noise_drop_r;
  logic        [          4:0] noise_raise_r;
  logic        [         33:0] noise_half_r;
  logic        [          4:0] noise_scale_r;
  // verilator lint_off UNUSEDSIGNAL
  logic        [         63:0] noise_wide;
  // verilator lint_on UNUSEDSIGNAL

  // The corrected error sum is acc 2^exp, the raw one the window sum itself
  logic        [AVG_SUM_W-1:0] noise_source_r;
  logic signed [          7:0] noise_exp_r;

  always_ff @(posedge i_clk) begin
    if (class_window_done) begin
      noise_source_r <= i_decision_corr ? AVG_SUM_W'(class_window_error) : window_error_r;
      noise_exp_r    <= i_decision_corr ? class_window_error_exp : 8'sd0;
    end
  end

  always_comb begin
    noise_position = '0;
    for (int bit_index = 0; bit_index < AVG_SUM_W; bit_index++) begin
      if (noise_source_r[bit_index]) begin
        noise_position = POS_W'(bit_index);
      end
    end
  end

  assign noise_normalized = noise_source_r << (POS_W'(AVG_SUM_W - 1) - noise_position_r);

  always_ff @(posedge i_clk) begin
    noise_position_r <= noise_position;
    noise_mant_r     <= noise_normalized[AVG_SUM_W-1-:16];
  end

  // verilator lint_off PINCONNECTEMPTY
  cdm_recip #(
      .USER_W(1)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(noise_go_r),
      .i_value(32'(window_cells_r)),
      .i_user (1'b0),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_user ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // The product is E_m * m with E = E_m 2^(p - 15) and 1/cells = m 2^-e
  always_ff @(posedge i_clk) begin
    noise_product_r <= noise_mant_r * recip_mant;
    noise_right_r <= $signed(
        {2'b0, recip_shift}
    ) + 8'sd15 - $signed(
        {2'b0, noise_position_r}
    ) - noise_exp_r;
  end

  // The factor V multiplies both halves of the product, and the sum keeps
  // floor(P V / 2^16). The product is at least 2^30, so the bits dropped stay
  // below the rounding point of any shift that is not a raise.
  always_ff @(posedge i_clk) begin
    noise_factor_r     <= i_est_noise_scale[window_set_r];
    noise_part_hi_r    <= noise_product_r[31:16] * noise_factor_r;
    noise_part_lo_r    <= 16'((32'(noise_product_r[15:0]) * 32'(noise_factor_r)) >> 16);
    noise_right_d_r[0] <= noise_right_r - 8'sd1;

    noise_scaled_r     <= noise_part_hi_r + 32'(noise_part_lo_r);
    noise_right_d_r[1] <= noise_right_d_r[0];
  end

  // A right shift is rounded, and one past 33 bits leaves nothing of the product.
  always_ff @(posedge i_clk) begin
    noise_drop_r  <= '0;
    noise_raise_r <= '0;
    if (noise_right_d_r[1] > 8'sd33) begin
      noise_drop_r <= 6'd34;
    end else if (noise_right_d_r[1] > 8'sd0) begin
      noise_drop_r <= 6'(noise_right_d_r[1]);
    end else begin
      noise_raise_r <= 5'(-noise_right_d_r[1]);
    end
    noise_half_r <= '0;
    if (noise_right_d_r[1] > 8'sd0 && noise_right_d_r[1] <= 8'sd33) begin
      noise_half_r <= 34'(1) << (noise_right_d_r[1] - 8'sd1);
    end
    noise_rounded_r <= 34'(noise_scaled_r) + noise_half_r;
  end

  assign noise_wide = (64'(noise_rounded_r) >> noise_drop_r) << noise_raise_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      noise_scale_r <= '0;
      o_noise_var   <= '0;
    end else begin
      noise_scale_r <= {noise_scale_r[3:0], recip_valid};
      if (noise_scale_r[4]) begin
        o_noise_var <= (noise_wide[63:32] != '0) ? 32'hFFFF_FFFF : noise_wide[31:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_request_served;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) end_r[0] |-> !symbol_pending_r;
  endproperty
  a_request_served :
  assert property (p_request_served)
  else $error("cdm_eqm_mer: symbol ended before the last MER was converted");

  property p_window_served;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      end_r[2] && window_full |-> !average_pending_r && !noise_go_r && !recip_valid;
  endproperty
  a_window_served :
  assert property (p_window_served)
  else $error("cdm_eqm_mer: averaging window ended before the last one was converted");
`endif

endmodule
