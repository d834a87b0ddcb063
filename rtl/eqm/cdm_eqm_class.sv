// =============================================================================
// cdm_eqm_class.sv : CSI class sums and their decision bias correction
// =============================================================================

module cdm_eqm_class
  import cdm_pkg::*;
  import cdm_eqm_pkg::*;
  import cdm_eqm_bias_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_add,
    input  logic                          i_first,
    input  logic                          i_counted,
    input  logic        [    CLASS_W-1:0] i_class,
    input  logic        [     TERM_W-1:0] i_signal,
    input  logic        [     TERM_W-1:0] i_error,
    input  logic                          i_symbol_end,
    input  logic        [  MER_SUM_W-1:0] i_symbol_signal,
    input  logic        [  MER_SUM_W-1:0] i_symbol_error,
    input  const_e                        i_symbol_const,
    input  logic                          i_window_end,
    input  logic        [  AVG_SUM_W-1:0] i_window_signal,
    input  logic        [  AVG_SUM_W-1:0] i_window_error,
    input  logic                          i_decision_corr,
    output logic                          o_db_req,
    output logic        [  AVG_SUM_W-1:0] o_db_num,
    output logic        [  AVG_SUM_W-1:0] o_db_den,
    input  logic                          i_db_grant,
    input  logic                          i_db_valid,
    input  logic        [   MER_DB_W-1:0] i_db_value,
    output logic                          o_symbol_done,
    output logic        [  AVG_SUM_W-1:0] o_symbol_num,
    output logic        [  AVG_SUM_W-1:0] o_symbol_den,
    output logic                          o_window_done,
    output logic        [  AVG_SUM_W-1:0] o_window_num,
    output logic        [  AVG_SUM_W-1:0] o_window_den,
    output logic        [CLASS_ACC_W-1:0] o_window_error,
    output logic signed [            7:0] o_window_error_exp
);

  // verilog_format: off
  localparam int unsigned HALF_W          = MER_SUM_W / 2;
  localparam int unsigned AVG_LO_W        = AVG_SUM_W / 2;
  localparam int unsigned SYM_POS_W       = 6;
  localparam int unsigned CLASS_SHIFT_MAX = AVG_SUM_W - MANT_W;
  localparam int unsigned FINAL_SHIFT_MAX = AVG_SUM_W - CLASS_ACC_W;
  localparam int unsigned PRODUCT_DROP    = 3;
  localparam int unsigned PRODUCT_W       = MANT_W + GAIN_W;
  localparam int unsigned CLASS_SLOTS     = 2 ** CLASS_W;
  localparam int unsigned ACC_EXP_BASE    = MANT_W - 1 + GAIN_FRAC - PRODUCT_DROP;
  localparam int unsigned EXP_W           = $bits(o_window_error_exp);
  localparam int unsigned END_STAGES      = 2;
  localparam int unsigned RESULT_STAGES   = 3;
  // verilog_format: on

  function automatic logic [SYM_POS_W-1:0] leading_one(input logic [AVG_SUM_W-1:0] value);
    logic [SYM_POS_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < AVG_SUM_W; bit_index++) begin
      if (value[bit_index]) begin
        position = SYM_POS_W'(bit_index);
      end
    end
    return position;
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol sums per class, added in two halves
  // ---------------------------------------------------------------------------
  logic [       HALF_W-1:0] signal_lo_r    [CLASSES];
  logic [       HALF_W-1:0] signal_hi_r    [CLASSES];
  logic [       HALF_W-1:0] error_lo_r     [CLASSES];
  logic [       HALF_W-1:0] error_hi_r     [CLASSES];
  logic                     signal_carry_r;
  logic                     error_carry_r;
  logic [TERM_W-HALF_W-1:0] signal_top_r;
  logic [TERM_W-HALF_W-1:0] error_top_r;
  logic [      CLASS_W-1:0] class_r;
  logic                     add_r;
  logic                     first_r;
  logic [       TERM_W-1:0] signal_add;
  logic [       TERM_W-1:0] error_add;

  assign signal_add = i_counted ? i_signal : '0;
  assign error_add  = i_counted ? i_error : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      add_r <= 1'b0;
    end else begin
      add_r <= i_add;
    end
  end

  always_ff @(posedge i_clk) begin
    class_r <= i_class;
    first_r <= i_first;
    if (i_add) begin
      signal_top_r <= signal_add[TERM_W-1:HALF_W];
      error_top_r  <= error_add[TERM_W-1:HALF_W];
      for (int index = 0; index < CLASSES; index++) begin
        if (CLASS_W'(index) == i_class) begin
          {signal_carry_r, signal_lo_r[index]} <= (i_first ? (HALF_W + 1)'(0)
              : (HALF_W + 1)'(signal_lo_r[index])) + (HALF_W + 1)'(signal_add[HALF_W-1:0]);
          {error_carry_r, error_lo_r[index]} <= (i_first ? (HALF_W + 1)'(0)
              : (HALF_W + 1)'(error_lo_r[index])) + (HALF_W + 1)'(error_add[HALF_W-1:0]);
        end else if (i_first) begin
          signal_lo_r[index] <= '0;
          error_lo_r[index]  <= '0;
        end
      end
    end
    if (add_r) begin
      for (int index = 0; index < CLASSES; index++) begin
        if (CLASS_W'(index) == class_r) begin
          signal_hi_r[index] <= (first_r ? '0 : signal_hi_r[index]) + HALF_W'(signal_top_r)
              + HALF_W'(signal_carry_r);
          error_hi_r[index] <= (first_r ? '0 : error_hi_r[index]) + HALF_W'(error_top_r)
              + HALF_W'(error_carry_r);
        end else if (first_r) begin
          signal_hi_r[index] <= '0;
          error_hi_r[index]  <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums per class
  // ---------------------------------------------------------------------------
  // A window that ends leaves its sums in place for the mantissas, and the
  // next symbol overwrites them.
  logic [  AVG_LO_W-1:0] window_lo_signal_r   [CLASSES];
  logic [  AVG_LO_W-1:0] window_hi_signal_r   [CLASSES];
  logic [  AVG_LO_W-1:0] window_lo_error_r    [CLASSES];
  logic [  AVG_LO_W-1:0] window_hi_error_r    [CLASSES];
  logic                  window_carry_signal_r[CLASSES];
  logic                  window_carry_error_r [CLASSES];
  logic [END_STAGES-1:0] symbol_end_r;
  logic [END_STAGES-1:0] window_end_r;
  logic                  restart_r;
  logic                  restart_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      symbol_end_r <= '0;
      window_end_r <= '0;
      restart_r    <= 1'b1;
      restart_hi_r <= 1'b1;
    end else begin
      symbol_end_r <= {symbol_end_r[0], i_symbol_end};
      window_end_r <= {window_end_r[0], i_window_end};
      if (i_window_end) begin
        restart_r <= 1'b1;
      end else if (i_symbol_end) begin
        restart_r <= 1'b0;
      end
      if (i_symbol_end) begin
        restart_hi_r <= restart_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < CLASSES; index++) begin
      if (i_symbol_end) begin
        {window_carry_signal_r[index], window_lo_signal_r[index]} <= (restart_r
            ? (AVG_LO_W + 1)'(0) : (AVG_LO_W + 1)'(window_lo_signal_r[index]))
            + (AVG_LO_W + 1)'({signal_hi_r[index], signal_lo_r[index]} & MER_SUM_W'(2 ** AVG_LO_W - 1));
        {window_carry_error_r[index], window_lo_error_r[index]} <= (restart_r
            ? (AVG_LO_W + 1)'(0) : (AVG_LO_W + 1)'(window_lo_error_r[index]))
            + (AVG_LO_W + 1)'({error_hi_r[index], error_lo_r[index]} & MER_SUM_W'(2 ** AVG_LO_W - 1));
      end
      if (symbol_end_r[0]) begin
        window_hi_signal_r[index] <= (restart_hi_r ? '0 : window_hi_signal_r[index])
            + AVG_LO_W'({signal_hi_r[index], signal_lo_r[index]} >> AVG_LO_W)
            + AVG_LO_W'(window_carry_signal_r[index]);
        window_hi_error_r[index] <= (restart_hi_r ? '0 : window_hi_error_r[index])
            + AVG_LO_W'({error_hi_r[index], error_lo_r[index]} >> AVG_LO_W)
            + AVG_LO_W'(window_carry_error_r[index]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mantissas below the leading one of the total
  // ---------------------------------------------------------------------------
  logic   [   MANT_W-1:0] symbol_signal_mant_r[CLASSES];
  logic   [   MANT_W-1:0] symbol_error_mant_r [CLASSES];
  logic   [   MANT_W-1:0] window_signal_mant_r[CLASSES];
  logic   [   MANT_W-1:0] window_error_mant_r [CLASSES];
  logic   [SYM_POS_W-1:0] symbol_signal_pos_r;
  logic   [SYM_POS_W-1:0] symbol_error_pos_r;
  logic   [SYM_POS_W-1:0] window_signal_pos_r;
  logic   [SYM_POS_W-1:0] window_error_pos_r;
  const_e                 symbol_const_r;
  logic   [AVG_SUM_W-1:0] window_signal_wide  [CLASSES];
  logic   [AVG_SUM_W-1:0] window_error_wide   [CLASSES];

  always_comb begin
    for (int index = 0; index < CLASSES; index++) begin
      window_signal_wide[index] = {window_hi_signal_r[index], window_lo_signal_r[index]};
      window_error_wide[index]  = {window_hi_error_r[index], window_lo_error_r[index]};
    end
  end

  // The loop reads the mantissas with a full CLASS_W index, so they are seen
  // through views of 2^CLASS_W entries whose spare entries read zero.
  logic [MANT_W-1:0] symbol_signal_view[CLASS_SLOTS];
  logic [MANT_W-1:0] symbol_error_view [CLASS_SLOTS];
  logic [MANT_W-1:0] window_signal_view[CLASS_SLOTS];
  logic [MANT_W-1:0] window_error_view [CLASS_SLOTS];

  always_comb begin
    for (int index = 0; index < CLASS_SLOTS; index++) begin
      if (index < CLASSES) begin
        symbol_signal_view[index] = symbol_signal_mant_r[index];
        symbol_error_view[index]  = symbol_error_mant_r[index];
        window_signal_view[index] = window_signal_mant_r[index];
        window_error_view[index]  = window_error_mant_r[index];
      end else begin
        symbol_signal_view[index] = '0;
        symbol_error_view[index]  = '0;
        window_signal_view[index] = '0;
        window_error_view[index]  = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_symbol_end) begin
      symbol_signal_pos_r <= leading_one(AVG_SUM_W'(i_symbol_signal));
      symbol_error_pos_r  <= leading_one(AVG_SUM_W'(i_symbol_error));
      symbol_const_r      <= i_symbol_const;
    end
    if (i_window_end) begin
      window_signal_pos_r <= leading_one(i_window_signal);
      window_error_pos_r  <= leading_one(i_window_error);
    end
    for (int index = 0; index < CLASSES; index++) begin
      if (symbol_end_r[0]) begin
        symbol_signal_mant_r[index] <= MANT_W'(({signal_hi_r[index], signal_lo_r[index]}
            << (SYM_POS_W'(MER_SUM_W - 1) - symbol_signal_pos_r)) >> (MER_SUM_W - MANT_W));
        symbol_error_mant_r[index] <= MANT_W'(({error_hi_r[index], error_lo_r[index]}
            << (SYM_POS_W'(MER_SUM_W - 1) - symbol_error_pos_r)) >> (MER_SUM_W - MANT_W));
      end
      if (window_end_r[0]) begin
        window_signal_mant_r[index] <= MANT_W'((window_signal_wide[index]
            << (SYM_POS_W'(AVG_SUM_W - 1) - window_signal_pos_r)) >> (AVG_SUM_W - MANT_W));
        window_error_mant_r[index] <= MANT_W'((window_error_wide[index]
            << (SYM_POS_W'(AVG_SUM_W - 1) - window_error_pos_r)) >> (AVG_SUM_W - MANT_W));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Class loop: one dB request per class
  // ---------------------------------------------------------------------------
  logic                        symbol_pending_r;
  logic                        window_pending_r;
  logic                        running_r;
  logic                        window_loop_r;
  logic        [  CLASS_W-1:0] request_index_r;
  logic                        requesting_r;
  logic        [  CLASS_W-1:0] result_index_r;
  logic signed [  SYM_POS_W:0] exponent_r;
  const_e                      loop_const_r;
  logic        [  CLASS_W-1:0] next_index;
  logic        [   MANT_W-1:0] next_signal;
  logic        [   MANT_W-1:0] next_error;
  logic        [  SHIFT_W-1:0] class_num_shift_r;
  logic        [  SHIFT_W-1:0] class_den_shift_r;
  logic        [  SHIFT_W-1:0] class_num_shift;
  logic        [  SHIFT_W-1:0] class_den_shift;
  logic        [SYM_POS_W-1:0] start_signal_pos;
  logic        [SYM_POS_W-1:0] start_error_pos;
  logic                        start;
  logic                        last_result;

  assign start    = !running_r && (symbol_pending_r || window_pending_r);
  assign o_db_req = requesting_r;

  always_comb begin
    next_index  = start ? '0 : request_index_r + 1'b1;
    next_signal = window_loop_r ? window_signal_view[next_index] : symbol_signal_view[next_index];
    next_error  = window_loop_r ? window_error_view[next_index] : symbol_error_view[next_index];
    if (start) begin
      next_signal = symbol_pending_r ? symbol_signal_view[0] : window_signal_view[0];
      next_error  = symbol_pending_r ? symbol_error_view[0] : window_error_view[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      symbol_pending_r <= 1'b0;
      window_pending_r <= 1'b0;
      running_r        <= 1'b0;
      window_loop_r    <= 1'b0;
      requesting_r     <= 1'b0;
      request_index_r  <= '0;
      result_index_r   <= '0;
    end else begin
      if (symbol_end_r[1]) begin
        symbol_pending_r <= 1'b1;
      end else if (start && symbol_pending_r) begin
        symbol_pending_r <= 1'b0;
      end
      if (window_end_r[1]) begin
        window_pending_r <= 1'b1;
      end else if (start && !symbol_pending_r) begin
        window_pending_r <= 1'b0;
      end

      if (start) begin
        running_r       <= 1'b1;
        window_loop_r   <= !symbol_pending_r;
        requesting_r    <= 1'b1;
        request_index_r <= '0;
        result_index_r  <= '0;
      end else begin
        if (requesting_r && i_db_grant) begin
          request_index_r <= next_index;
          if (request_index_r == CLASS_W'(CLASSES - 1)) begin
            requesting_r <= 1'b0;
          end
        end
        if (i_db_valid) begin
          result_index_r <= result_index_r + 1'b1;
        end
        if (last_result) begin
          running_r     <= 1'b0;
          window_loop_r <= 1'b0;
        end
      end
    end
  end

  // Constellation, exponent and shifts of the loop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      loop_const_r      <= CONST_QPSK;
      exponent_r        <= '0;
      class_num_shift_r <= '0;
      class_den_shift_r <= '0;
    end else begin
      if (start) begin
        loop_const_r <= symbol_pending_r ? symbol_const_r : loop_const_r;
        exponent_r   <= $signed({1'b0, start_signal_pos}) - $signed({1'b0, start_error_pos});
      end
      class_num_shift_r <= class_num_shift;
      class_den_shift_r <= class_den_shift;
    end
  end

  // Operand shifts of a class
  function automatic logic [SHIFT_W-1:0] class_shift(input logic [SYM_POS_W-1:0] upper,
                                                     input logic [SYM_POS_W-1:0] lower);
    logic signed [SYM_POS_W:0] difference;
    difference = $signed({1'b0, upper}) - $signed({1'b0, lower});
    if (difference <= 0) begin
      return '0;
    end
    return (difference > (SYM_POS_W + 1)'(CLASS_SHIFT_MAX)) ? SHIFT_W'(CLASS_SHIFT_MAX)
        : SHIFT_W'(difference);
  endfunction

  // The shifts follow the totals of the loop being started, and hold through it
  assign start_signal_pos = symbol_pending_r ? symbol_signal_pos_r : window_signal_pos_r;
  assign start_error_pos  = symbol_pending_r ? symbol_error_pos_r : window_error_pos_r;

  always_comb begin
    class_num_shift = class_num_shift_r;
    class_den_shift = class_den_shift_r;
    if (start) begin
      class_num_shift = class_shift(start_signal_pos, start_error_pos);
      class_den_shift = class_shift(start_error_pos, start_signal_pos);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start || (requesting_r && i_db_grant && request_index_r != CLASS_W'(CLASSES - 1))) begin
      o_db_num <= AVG_SUM_W'(next_signal) << class_num_shift;
      o_db_den <= AVG_SUM_W'(next_error) << class_den_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Gains, products and the corrected sums
  // ---------------------------------------------------------------------------
  logic                   gain_valid_r;
  logic                   product_valid_r;
  logic                   accumulate_valid_r;
  logic                   first_class_r        [RESULT_STAGES];
  logic                   last_class_r         [RESULT_STAGES];
  logic [ BIAS_BIN_W-1:0] gain_bin_r;
  logic [     MANT_W-1:0] result_signal_r;
  logic [     MANT_W-1:0] result_error_r;
  logic [     GAIN_W-1:0] signal_gain_r;
  logic [     GAIN_W-1:0] error_gain_r;
  logic [     MANT_W-1:0] gained_signal_mant_r;
  logic [     MANT_W-1:0] gained_error_mant_r;
  logic [  PRODUCT_W-1:0] signal_product_r;
  logic [  PRODUCT_W-1:0] error_product_r;
  logic [CLASS_ACC_W-1:0] signal_acc_r;
  logic [CLASS_ACC_W-1:0] error_acc_r;
  logic                   done_r;

  localparam logic signed [MER_DB_W-1:0] GAIN_TOP = MER_DB_W'(((BIAS_LAST_BIN + 1) << BIAS_BIN_DROP) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      gain_valid_r       <= 1'b0;
      product_valid_r    <= 1'b0;
      accumulate_valid_r <= 1'b0;
      done_r             <= 1'b0;
    end else begin
      gain_valid_r       <= i_db_valid;
      product_valid_r    <= gain_valid_r;
      accumulate_valid_r <= product_valid_r;
      done_r             <= accumulate_valid_r && last_class_r[2];
    end
  end

  assign last_result = done_r;

  always_ff @(posedge i_clk) begin
    // Bin of the raw MER of the class, 0 to 32 dB
    if ($signed(i_db_value) < 0) begin
      gain_bin_r <= '0;
    end else if ($signed(i_db_value) > GAIN_TOP) begin
      gain_bin_r <= BIAS_BIN_W'(BIAS_LAST_BIN);
    end else begin
      gain_bin_r <= i_db_value[BIAS_BIN_DROP+:BIAS_BIN_W];
    end
    result_signal_r  <= window_loop_r ? window_signal_view[result_index_r]
                                      : symbol_signal_view[result_index_r];
    result_error_r   <= window_loop_r ? window_error_view[result_index_r]
                                      : symbol_error_view[result_index_r];
    first_class_r[0] <= result_index_r == '0;
    last_class_r[0] <= result_index_r == CLASS_W'(CLASSES - 1);

    if (!i_decision_corr) begin
      signal_gain_r <= GAIN_W'(2 ** GAIN_FRAC);
      error_gain_r  <= GAIN_W'(2 ** GAIN_FRAC);
    end else begin
      case (loop_const_r)
        CONST_16QAM: begin
          signal_gain_r <= signal_gain_16qam(gain_bin_r);
          error_gain_r  <= error_gain_16qam(gain_bin_r);
        end
        CONST_64QAM: begin
          signal_gain_r <= signal_gain_64qam(gain_bin_r);
          error_gain_r  <= error_gain_64qam(gain_bin_r);
        end
        default: begin
          signal_gain_r <= signal_gain_qpsk(gain_bin_r);
          error_gain_r  <= error_gain_qpsk(gain_bin_r);
        end
      endcase
    end
    gained_signal_mant_r <= result_signal_r;
    gained_error_mant_r  <= result_error_r;
    first_class_r[1]     <= first_class_r[0];
    last_class_r[1]      <= last_class_r[0];

    signal_product_r     <= gained_signal_mant_r * signal_gain_r;
    error_product_r      <= gained_error_mant_r * error_gain_r;
    first_class_r[2]     <= first_class_r[1];
    last_class_r[2]      <= last_class_r[1];

    if (accumulate_valid_r) begin
      signal_acc_r <= (first_class_r[2] ? '0 : signal_acc_r)
          + CLASS_ACC_W'(signal_product_r >> PRODUCT_DROP);
      error_acc_r <= (first_class_r[2] ? '0 : error_acc_r)
          + CLASS_ACC_W'(error_product_r >> PRODUCT_DROP);
    end
  end

  // ---------------------------------------------------------------------------
  // Results of a loop
  // ---------------------------------------------------------------------------
  // The ratio keeps the exponent difference of the totals up to 24 bits,
  // which is only reached above 72 dB.
  logic [SHIFT_W-1:0] final_num_shift;
  logic [SHIFT_W-1:0] final_den_shift;

  always_comb begin
    final_num_shift = '0;
    final_den_shift = '0;
    if (exponent_r > (SYM_POS_W + 1)'(FINAL_SHIFT_MAX)) begin
      final_num_shift = SHIFT_W'(FINAL_SHIFT_MAX);
    end else if (exponent_r > 0) begin
      final_num_shift = SHIFT_W'(exponent_r);
    end else if (exponent_r < -(SYM_POS_W + 1)'(FINAL_SHIFT_MAX)) begin
      final_den_shift = SHIFT_W'(FINAL_SHIFT_MAX);
    end else if (exponent_r < 0) begin
      final_den_shift = SHIFT_W'(-exponent_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_symbol_done <= 1'b0;
      o_window_done <= 1'b0;
    end else begin
      o_symbol_done <= done_r && !window_loop_r;
      o_window_done <= done_r && window_loop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_r && !window_loop_r) begin
      o_symbol_num <= AVG_SUM_W'(signal_acc_r) << final_num_shift;
      o_symbol_den <= AVG_SUM_W'(error_acc_r) << final_den_shift;
    end
    if (done_r && window_loop_r) begin
      o_window_num       <= AVG_SUM_W'(signal_acc_r) << final_num_shift;
      o_window_den       <= AVG_SUM_W'(error_acc_r) << final_den_shift;
      o_window_error     <= error_acc_r;
      o_window_error_exp <= EXP_W'($signed({1'b0, window_error_pos_r})) - EXP_W'(ACC_EXP_BASE);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_loop_free;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_symbol_end |-> !symbol_pending_r && !window_pending_r && !running_r;
  endproperty
  a_loop_free :
  assert property (p_loop_free)
  else $error("cdm_eqm_class: symbol ended before the class loop finished");

  property p_results_in_loop;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_db_valid |-> running_r;
  endproperty
  a_results_in_loop :
  assert property (p_results_in_loop)
  else $error("cdm_eqm_class: class result outside a loop");

  property p_idle_kind;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) !running_r |-> !window_loop_r;
  endproperty
  a_idle_kind :
  assert property (p_idle_kind)
  else $error("cdm_eqm_class: window loop flagged with no loop running");

  property p_known_control;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) !$isunknown(
        {o_db_req, o_symbol_done, o_window_done, done_r}
    );
  endproperty
  a_known_control :
  assert property (p_known_control)
  else $error("cdm_eqm_class: loop control unknown");

  property p_results_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      gain_valid_r || product_valid_r || accumulate_valid_r |-> running_r;
  endproperty
  a_results_in_flight :
  assert property (p_results_in_flight)
  else $error("cdm_eqm_class: class result in flight outside a loop");

  property p_class_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_add |-> i_class < CLASS_W'(CLASSES);
  endproperty
  a_class_range :
  assert property (p_class_range)
  else $error("cdm_eqm_class: class out of range");

  property p_request_index_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      requesting_r |-> request_index_r < CLASS_W'(CLASSES);
  endproperty
  a_request_index_range :
  assert property (p_request_index_range)
  else $error("cdm_eqm_class: class request index out of range");

  property p_result_index_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_db_valid |-> result_index_r < CLASS_W'(CLASSES);
  endproperty
  a_result_index_range :
  assert property (p_result_index_range)
  else $error("cdm_eqm_class: class result index out of range");

  property p_db_request_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_db_req && !i_db_grant |=> o_db_req && $stable(
        o_db_num
    ) && $stable(
        o_db_den
    );
  endproperty
  a_db_request_held :
  assert property (p_db_request_held)
  else $error("cdm_eqm_class: dB request dropped or changed before its grant");
`endif

endmodule
