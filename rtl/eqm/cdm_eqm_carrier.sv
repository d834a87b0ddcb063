// =============================================================================
// cdm_eqm_carrier.sv : per-carrier MER memory and its bank
// =============================================================================

module cdm_eqm_carrier
  import cdm_pkg::*;
  import cdm_eqm_pkg::*;
  import cdm_eqm_bias_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_term_valid,
    input  logic        [ CAR_SUM_W-1:0] i_term,
    // verilator lint_off UNUSEDSIGNAL
    // Y, H and the write data of the bus are not needed here.
    input  meas_beat_t                   i_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         i_arm,
    input  logic        [           3:0] i_carrier_log2,
    input  logic                         i_decision_corr,
    input  logic signed [          15:0] i_corr_qpsk,
    input  logic signed [          15:0] i_corr_16qam,
    input  logic signed [          15:0] i_corr_64qam,
    input  set_words_t                   i_est_noise_db,
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_req_t                     i_cfg_req,
    // verilator lint_on UNUSEDSIGNAL
    output cfg_rsp_t                     o_cfg_rsp,
    output logic                         o_db_req,
    output logic        [ AVG_SUM_W-1:0] o_db_num,
    output logic        [ AVG_SUM_W-1:0] o_db_den,
    input  logic                         i_db_valid,
    input  db_tag_e                      i_db_tag,
    input  logic        [  MER_DB_W-1:0] i_db_value,
    input  logic        [BIAS_BIN_W-1:0] i_db_bin,
    output logic                         o_busy,
    output logic                         o_done,
    output logic                         o_pulse
);

  localparam int unsigned WORD_W = CAR_SUM_W + 2;
  localparam int unsigned SYMBOLS_W = CAR_MAX_LOG2 + 1;
  localparam int unsigned NUM_BASE = 22;  // a unit-power cell's term is 2^22
  localparam logic [31:0] NOT_MEASURED = 32'h8000_0000;

  // ---------------------------------------------------------------------------
  // Measurement control
  // ---------------------------------------------------------------------------
  // The decision for a symbol is taken on its first cell and held for the
  // rest of it, so the first cell already writes or adds.
  carrier_state_e                 state_r;
  carrier_state_e                 state_nxt;
  logic                           measure_r;
  logic                           measure_nxt;
  logic                           overwrite_r;
  logic                           overwrite_nxt;
  logic           [SYMBOLS_W-1:0] symbols_r;
  logic           [SYMBOLS_W-1:0] symbols_nxt;
  logic           [          3:0] length_r;
  logic           [          3:0] length_nxt;
  mode_e                          mode_r;
  const_e                         const_r;
  logic           [          1:0] set_r;
  logic                           finish;
  logic                           cell_measure;
  logic                           cell_overwrite;
  logic           [          2:0] done_delay_r;
  logic           [          3:0] length_clamped;

  assign length_clamped = (i_carrier_log2 > 4'(CAR_MAX_LOG2)) ? 4'(CAR_MAX_LOG2) : i_carrier_log2;

  always_comb begin
    state_nxt     = state_r;
    measure_nxt   = measure_r;
    overwrite_nxt = overwrite_r;
    symbols_nxt   = symbols_r;
    length_nxt    = length_r;
    finish        = 1'b0;

    if (i_term_valid && i_beat.first) begin
      measure_nxt   = 1'b0;
      overwrite_nxt = 1'b0;
      if (state_r == CARRIER_ARMED && i_beat.est_valid) begin
        state_nxt     = CARRIER_RUN;
        measure_nxt   = 1'b1;
        overwrite_nxt = 1'b1;
        symbols_nxt   = '0;
        length_nxt    = length_clamped;
      end else if (state_r == CARRIER_RUN && !i_beat.est_valid) begin
        state_nxt = CARRIER_ARMED;
      end else if (state_r == CARRIER_RUN) begin
        measure_nxt   = 1'b1;
        overwrite_nxt = i_beat.seq_break;
        if (i_beat.seq_break) begin
          symbols_nxt = '0;
        end
      end
    end

    cell_measure   = measure_nxt;
    cell_overwrite = overwrite_nxt;

    if (i_term_valid && i_beat.last && measure_nxt) begin
      measure_nxt = 1'b0;
      symbols_nxt = symbols_nxt + 1'b1;
      if (symbols_nxt == SYMBOLS_W'(1) << length_nxt) begin
        state_nxt = CARRIER_IDLE;
        finish    = 1'b1;
      end
    end

    if (i_arm) begin
      state_nxt   = CARRIER_ARMED;
      measure_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r      <= CARRIER_IDLE;
      measure_r    <= 1'b0;
      overwrite_r  <= 1'b0;
      symbols_r    <= '0;
      length_r     <= '0;
      done_delay_r <= '0;
      o_done       <= 1'b0;
      o_pulse      <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      measure_r    <= measure_nxt;
      overwrite_r  <= overwrite_nxt;
      symbols_r    <= symbols_nxt;
      length_r     <= length_nxt;
      done_delay_r <= {done_delay_r[1:0], finish && !i_arm};
      o_pulse      <= done_delay_r[2];
      if (i_arm) begin
        o_done <= 1'b0;
      end else if (done_delay_r[2]) begin
        o_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_term_valid && i_beat.first && state_r == CARRIER_ARMED && i_beat.est_valid) begin
      mode_r  <= i_beat.mode;
      const_r <= i_beat.constellation;
      set_r   <= i_beat.interp_set;
    end
  end

  assign o_busy = state_r != CARRIER_IDLE || done_delay_r != '0;

  // ---------------------------------------------------------------------------
  // Memory: read at the term, add, write three clocks later
  // ---------------------------------------------------------------------------
  logic                          bus_read;
  logic                          bus_in_range;
  logic                          ram_re;
  logic          [CARRIER_W-1:0] ram_raddr;
  logic          [   WORD_W-1:0] ram_rdata;
  carrier_word_t                 old_word_r;
  logic                          update_r       [3];
  logic                          update_over_r;
  logic                          update_data_r;
  logic                          update_pilot_r;
  logic          [CARRIER_W-1:0] update_addr_r  [3];
  logic          [CAR_SUM_W-1:0] update_term_r;
  carrier_word_t                 new_word_r;
  logic          [  CAR_SUM_W:0] added;

  assign ram_re    = i_term_valid || bus_read;
  assign ram_raddr = i_term_valid ? i_beat.carrier : CARRIER_W'(i_cfg_req.addr);
  assign added     = (CAR_SUM_W + 1)'(old_word_r.total) + (CAR_SUM_W + 1)'(update_term_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      update_r[0] <= 1'b0;
      update_r[1] <= 1'b0;
      update_r[2] <= 1'b0;
    end else begin
      update_r[0] <= i_term_valid && cell_measure;
      update_r[1] <= update_r[0];
      update_r[2] <= update_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_term_valid) begin
      update_over_r    <= cell_overwrite;
      update_data_r    <= i_beat.cell_type == CELL_DATA;
      update_pilot_r   <= i_beat.cell_type == CELL_SCATTERED;
      update_addr_r[0] <= i_beat.carrier;
      update_term_r    <= (i_beat.cell_type == CELL_DATA) ? i_term : '0;
    end
    old_word_r       <= ram_rdata;
    update_addr_r[1] <= update_addr_r[0];
    update_addr_r[2] <= update_addr_r[1];
    if (update_over_r) begin
      new_word_r.data  <= update_data_r;
      new_word_r.pilot <= update_pilot_r;
      new_word_r.total <= update_term_r;
    end else begin
      new_word_r.data  <= old_word_r.data || update_data_r;
      new_word_r.pilot <= old_word_r.pilot || update_pilot_r;
      new_word_r.total <= added[CAR_SUM_W] ? '1 : added[CAR_SUM_W-1:0];
    end
  end

  cdm_ram_1r1w #(
      .DEPTH(K_8K),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (update_r[2]),
      .i_waddr(update_addr_r[2]),
      .i_wdata(new_word_r),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Bank: read, count the carrier's data cells, convert to dB
  // ---------------------------------------------------------------------------
  // A carrier with a scattered pilot held data in three symbols of four, or
  // in one of two for L = 1.
  logic                        bus_read_r;
  logic                        bus_fetch_r;
  logic                        bus_convert_r;
  logic                        bus_measured_r;
  logic                        bus_result_r;
  logic                        bus_done;
  logic        [         31:0] bus_word;
  logic        [AVG_SUM_W-1:0] cells_scaled;
  logic signed [         15:0] correction;
  logic signed [   MER_DB_W:0] offset_r;
  logic signed [ MER_DB_W+1:0] shifted_r;
  logic        [   BIAS_W-1:0] bias;
  logic        [CARRIER_W-1:0] carrier_count;
  logic signed [ MER_DB_W+1:0] corrected_sum;

  assign carrier_count = (mode_r == MODE_8K) ? CARRIER_W'(K_8K) : CARRIER_W'(K_2K);

  always_comb begin
    if (!old_word_r.pilot) begin
      cells_scaled = AVG_SUM_W'(1) << (NUM_BASE + 32'(length_r));
    end else if (length_r >= 4'd2) begin
      cells_scaled = AVG_SUM_W'(3) << (NUM_BASE - 2 + 32'(length_r));
    end else begin
      cells_scaled = AVG_SUM_W'(1) << NUM_BASE;
    end
  end

  assign o_db_req = bus_fetch_r;
  assign o_db_num = cells_scaled;
  assign o_db_den = AVG_SUM_W'(old_word_r.total);

  always_comb begin
    case (const_r)
      CONST_16QAM: correction = i_corr_16qam;
      CONST_64QAM: correction = i_corr_64qam;
      default:     correction = i_corr_qpsk;
    endcase
  end

  // The correction and the estimate noise correction are summed ahead, so
  // the stage of the bias lookup holds one add and the answer one subtract.
  always_ff @(posedge i_clk) begin
    offset_r  <= (MER_DB_W + 1)'(correction) + (MER_DB_W + 1)'($signed(i_est_noise_db[set_r]));
    shifted_r <= (MER_DB_W + 2)'($signed(i_db_value)) + (MER_DB_W + 2)'(offset_r);
  end

  cdm_eqm_bias u_bias (
      .i_clk          (i_clk),
      .i_enable       (i_decision_corr),
      .i_valid        (i_db_valid),
      .i_constellation(const_r),
      .i_bin          (i_db_bin),
      .o_bias         (bias)
  );

  assign corrected_sum = (MER_DB_W + 2)'(shifted_r) - (MER_DB_W + 2)'($signed({1'b0, bias}));

  always_comb begin
    if (!bus_measured_r) begin
      bus_word = NOT_MEASURED;
    end else if (corrected_sum > (MER_DB_W + 2)'(DB_MAX)) begin
      bus_word = {16'b0, MER_DB_W'(DB_MAX)};
    end else if (corrected_sum < -(MER_DB_W + 2)'(DB_MAX)) begin
      bus_word = {16'b0, MER_DB_W'(-DB_MAX)};
    end else begin
      bus_word = {16'b0, MER_DB_W'(corrected_sum)};
    end
  end

  assign bus_done = bus_result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bus_read_r     <= 1'b0;
      bus_fetch_r    <= 1'b0;
      bus_convert_r  <= 1'b0;
      bus_measured_r <= 1'b0;
      bus_result_r   <= 1'b0;
    end else begin
      bus_read_r   <= bus_read;
      bus_fetch_r  <= bus_read_r;
      bus_result_r <= bus_convert_r && i_db_valid && i_db_tag == DB_CARRIER;
      if (bus_fetch_r) begin
        bus_convert_r  <= 1'b1;
        bus_measured_r <= old_word_r.data;
      end else if (bus_result_r) begin
        bus_convert_r <= 1'b0;
      end
    end
  end

  // Results exist only while a measurement is held and for the measured mode
  assign bus_in_range = o_done && (i_cfg_req.addr < TABLE_ADDR_W'(carrier_count));

  cdm_eqm_bank #(
      .TABLE(TABLE_CARRIER_MER),
      .EMPTY(NOT_MEASURED)
  ) u_bank (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_cfg_req   (i_cfg_req),
      .i_hold      (i_term_valid),
      .i_in_range  (bus_in_range),
      .o_read      (bus_read),
      .i_data_valid(bus_done),
      .i_data      (bus_word),
      .o_cfg_rsp   (o_cfg_rsp)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_term_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_term_valid |=> !i_term_valid [* (CARRIER_SLOT - 1)];
  endproperty
  a_term_spacing :
  assert property (p_term_spacing)
  else $error("cdm_eqm_carrier: cells closer than one carrier slot");
`endif

endmodule
