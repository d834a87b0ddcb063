// =============================================================================
// cdm_acq_int.sv : integer carrier offset search on widened pilots
// =============================================================================

module cdm_acq_int
  import cdm_pkg::*;
  import cdm_acq_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_int_start,
    input  logic        [           7:0] i_int_ratio,
    input  logic                         i_bin_valid,
    input  bin_beat_t                    i_bin,
    // Only the mode and the sequence number are read.
    // verilator lint_off UNUSEDSIGNAL
    input  desc_t                        i_bin_desc,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         o_int_valid,
    output logic signed [NCO_WORD_W-1:0] o_int_word,
    output logic                         o_int_done,
    output logic                         o_int_fail,
    output logic signed [           4:0] o_int_offset
);

  localparam int unsigned SPAN = 2 * INT_SEARCH_SPAN + 1;
  localparam int unsigned SPAN_W = 5;
  localparam int unsigned STORE_DEPTH = 4096;
  localparam int unsigned STORE_W = 12;
  localparam int unsigned PROD_W = 20;
  localparam int unsigned PROD_SHIFT = 12;
  localparam int unsigned ACC_W = 28;
  localparam int unsigned ACC_SHIFT = 5;
  localparam int unsigned MAG_IN_W = 20;
  localparam int unsigned TOTAL_W = 28;
  localparam int unsigned DRAIN = 32;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  search_e               state_r;
  logic                  start_d_r;
  logic                  start;
  logic                  pilot_beat;
  logic                  pass_end;
  logic    [  SEQ_W-1:0] seq_r;
  logic    [STORE_W-1:0] ordinal_r;
  logic    [ SPAN_W-1:0] offset_r;
  logic                  correlate;
  logic                  pass_ok;
  logic                  pass_ok_r;
  logic                  in_pass_r;
  logic                  skip_r;
  logic    [ SPAN_W-1:0] flush_index_r;
  logic    [        5:0] drain_r;
  logic    [ SPAN_W-1:0] pick_index_r;

  assign start = i_int_start && !start_d_r;
  assign pilot_beat = i_bin_valid && (i_bin.pass == PASS_PILOT);
  assign pass_end = pilot_beat && i_bin.last;
  assign pass_ok    = i_bin.first ? (i_bin_desc.seq == seq_r + 1'b1 && !i_bin_desc.seq_break) :
                                    pass_ok_r;
  assign correlate = pilot_beat && (state_r == SEARCH_SECOND) && pass_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      start_d_r     <= 1'b0;
      state_r       <= SEARCH_IDLE;
      seq_r         <= '0;
      ordinal_r     <= '0;
      offset_r      <= '0;
      flush_index_r <= '0;
      drain_r       <= '0;
      pass_ok_r     <= 1'b0;
      in_pass_r     <= 1'b0;
      skip_r        <= 1'b0;
    end else begin
      start_d_r <= i_int_start;
      if (pilot_beat) begin
        pass_ok_r <= pass_ok;
        in_pass_r <= !i_bin.last && (state_r == SEARCH_FIRST) && (in_pass_r || i_bin.first);
        ordinal_r <= i_bin.last ? '0 : ordinal_r + 1'b1;
        offset_r  <= (i_bin.last || offset_r == SPAN_W'(SPAN - 1)) ? '0 : offset_r + 1'b1;
        if (i_bin.first) begin
          seq_r <= i_bin_desc.seq;
        end
      end
      case (state_r)
        SEARCH_IDLE: begin
          if (start) begin
            state_r <= SEARCH_FIRST;
            skip_r  <= 1'b1;
          end
        end
        SEARCH_FIRST: begin
          if (pass_end && in_pass_r) begin
            if (skip_r) begin
              skip_r <= 1'b0;
            end else begin
              state_r <= SEARCH_SECOND;
            end
          end
        end
        SEARCH_SECOND: begin
          if (pass_end && correlate) begin
            state_r <= SEARCH_SETTLE;
            drain_r <= '0;
          end
        end
        SEARCH_SETTLE: begin
          drain_r <= drain_r + 1'b1;
          if (drain_r == 6'd4) begin
            state_r       <= SEARCH_FLUSH;
            flush_index_r <= '0;
          end
        end
        SEARCH_FLUSH: begin
          flush_index_r <= flush_index_r + 1'b1;
          if (flush_index_r == SPAN_W'(SPAN - 1)) begin
            state_r <= SEARCH_DRAIN;
            drain_r <= '0;
          end
        end
        SEARCH_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          if (drain_r == 6'(DRAIN)) begin
            state_r <= SEARCH_PICK;
          end
        end
        SEARCH_PICK: begin
          if (pick_index_r == SPAN_W'(SPAN + 1)) begin
            state_r <= SEARCH_REPORT;
          end
        end
        default: begin
          state_r <= SEARCH_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Previous symbol store
  // ---------------------------------------------------------------------------
  // The read returns the previous symbol's bin at the same ordinal while
  // the new one is written.
  logic               store_we;
  cplx_t              old_bin;
  cplx_t              new_bin_r;
  logic               product_go_r;
  logic  [SPAN_W-1:0] product_offset_r;
  logic  [       3:0] product_band_r;

  // The first whole pass after the start is never stored. Its window was
  // taken before the fractional word reached the NCO, and a residual of half a
  // spacing there splits every pilot over two hypotheses.
  assign store_we = pilot_beat && (state_r == SEARCH_SECOND ||
                                   (state_r == SEARCH_FIRST && !skip_r && (in_pass_r || i_bin.first)));

  cdm_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(2 * SAMPLE_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (store_we),
      .i_waddr(ordinal_r),
      .i_wdata(i_bin.data),
      .i_re   (store_we),
      .i_raddr(ordinal_r),
      .o_rdata(old_bin)
  );

  // 2K sub-bands are 1024 carriers wide and 8K ones 512. A narrower 2K band
  // holds too few pilots to lift the winner over the data carriers behind a
  // 0 dB echo.
  logic signed [BIN_W-1:0] pilot_carrier;
  logic        [      3:0] band;

  assign pilot_carrier = i_bin.carrier - BIN_W'(offset_r) + BIN_W'(INT_SEARCH_SPAN);
  assign band = (i_bin_desc.mode == MODE_8K) ? 4'(pilot_carrier >>> 9) : 4'(pilot_carrier >>> 10);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      product_go_r <= 1'b0;
    end else begin
      product_go_r <= correlate;
    end
    new_bin_r        <= i_bin.data;
    product_offset_r <= offset_r;
    product_band_r   <= band;
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // The store output is a select across its macros, so both bins get a
  // register of their own before the multiply.
  cplx_t                        operand_new_r;
  cplx_t                        operand_old_r;
  logic                         operand_go_r;
  logic        [    SPAN_W-1:0] operand_offset_r;
  logic        [           3:0] operand_band_r;
  logic signed [2*SAMPLE_W-1:0] part_rr_r;
  logic signed [2*SAMPLE_W-1:0] part_ii_r;
  logic signed [2*SAMPLE_W-1:0] part_ir_r;
  logic signed [2*SAMPLE_W-1:0] part_ri_r;
  logic                         part_go_r;
  logic        [    SPAN_W-1:0] part_offset_r;
  logic        [           3:0] part_band_r;
  logic signed [    PROD_W-1:0] prod_re_r;
  logic signed [    PROD_W-1:0] prod_im_r;
  logic                         prod_go_r;
  logic        [    SPAN_W-1:0] prod_offset_r;
  logic        [           3:0] prod_band_r;
  logic signed [  2*SAMPLE_W:0] sum_re;
  logic signed [  2*SAMPLE_W:0] sum_im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      operand_go_r <= 1'b0;
      part_go_r    <= 1'b0;
      prod_go_r    <= 1'b0;
    end else begin
      operand_go_r <= product_go_r;
      part_go_r    <= operand_go_r;
      prod_go_r    <= part_go_r;
    end
    operand_new_r    <= new_bin_r;
    operand_old_r    <= old_bin;
    operand_offset_r <= product_offset_r;
    operand_band_r   <= product_band_r;
    part_rr_r        <= operand_new_r.re * operand_old_r.re;
    part_ii_r        <= operand_new_r.im * operand_old_r.im;
    part_ir_r        <= operand_new_r.im * operand_old_r.re;
    part_ri_r        <= operand_new_r.re * operand_old_r.im;
    part_offset_r    <= operand_offset_r;
    part_band_r      <= operand_band_r;
    prod_re_r        <= PROD_W'(sum_re >>> PROD_SHIFT);
    prod_im_r        <= PROD_W'(sum_im >>> PROD_SHIFT);
    prod_offset_r    <= part_offset_r;
    prod_band_r      <= part_band_r;
  end

  assign sum_re = (2 * SAMPLE_W + 1)'(part_rr_r) + (2 * SAMPLE_W + 1)'(part_ii_r);
  assign sum_im = (2 * SAMPLE_W + 1)'(part_ir_r) - (2 * SAMPLE_W + 1)'(part_ri_r);

  // ---------------------------------------------------------------------------
  // Sub-band accumulators
  // ---------------------------------------------------------------------------
  // An accumulator is handed to the magnitude CORDIC when its offset moves
  // into a new sub-band, and all of them once more at the end of the pass.
  logic signed [ ACC_W-1:0] acc_re_r      [SPAN];
  logic signed [ ACC_W-1:0] acc_im_r      [SPAN];
  logic        [       3:0] acc_band_r    [SPAN];
  logic                     acc_used_r    [SPAN];
  logic                     dump;
  logic        [SPAN_W-1:0] dump_index;
  logic                     flushing;
  logic signed [ ACC_W-1:0] prod_acc_re;
  logic signed [ ACC_W-1:0] prod_acc_im;
  logic        [       3:0] prod_acc_band;
  logic                     prod_acc_used;
  logic signed [ ACC_W-1:0] dump_re;
  logic signed [ ACC_W-1:0] dump_im;
  logic                     flush_used;

  // Selected by comparison with each entry, so that no read can leave the
  // 17 entries.
  always_comb begin
    prod_acc_re   = '0;
    prod_acc_im   = '0;
    prod_acc_band = '0;
    prod_acc_used = 1'b0;
    dump_re       = '0;
    dump_im       = '0;
    flush_used    = 1'b0;
    for (int index = 0; index < SPAN; index++) begin
      if (prod_offset_r == SPAN_W'(index)) begin
        prod_acc_re   = acc_re_r[index];
        prod_acc_im   = acc_im_r[index];
        prod_acc_band = acc_band_r[index];
        prod_acc_used = acc_used_r[index];
      end
      if (flush_index_r == SPAN_W'(index)) begin
        flush_used = acc_used_r[index];
      end
      if (dump_index == SPAN_W'(index)) begin
        dump_re = acc_re_r[index];
        dump_im = acc_im_r[index];
      end
    end
  end

  assign flushing = state_r == SEARCH_FLUSH;
  assign dump_index = flushing ? flush_index_r : prod_offset_r;
  assign dump       = flushing ? flush_used :
                      (prod_go_r && prod_acc_used && (prod_acc_band != prod_band_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || state_r == SEARCH_IDLE) begin
      for (int index = 0; index < SPAN; index++) begin
        acc_re_r[index]   <= '0;
        acc_im_r[index]   <= '0;
        acc_band_r[index] <= '0;
        acc_used_r[index] <= 1'b0;
      end
    end else begin
      for (int index = 0; index < SPAN; index++) begin
        if (flushing) begin
          if (flush_index_r == SPAN_W'(index)) begin
            acc_used_r[index] <= 1'b0;
          end
        end else if (prod_go_r && prod_offset_r == SPAN_W'(index)) begin
          acc_used_r[index] <= 1'b1;
          acc_band_r[index] <= prod_band_r;
          if (dump || !prod_acc_used) begin
            acc_re_r[index] <= ACC_W'(prod_re_r);
            acc_im_r[index] <= ACC_W'(prod_im_r);
          end else begin
            acc_re_r[index] <= prod_acc_re + ACC_W'(prod_re_r);
            acc_im_r[index] <= prod_acc_im + ACC_W'(prod_im_r);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitudes
  // ---------------------------------------------------------------------------
  function automatic logic signed [MAG_IN_W-1:0] scale(input logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] shifted;
    shifted = value >>> ACC_SHIFT;
    if (shifted > ACC_W'(2 ** (MAG_IN_W - 1) - 1)) return MAG_IN_W'(2 ** (MAG_IN_W - 1) - 1);
    if (shifted < -ACC_W'(2 ** (MAG_IN_W - 1) - 1)) return -MAG_IN_W'(2 ** (MAG_IN_W - 1) - 1);
    return MAG_IN_W'(shifted);
  endfunction

  logic                      mag_valid;
  logic signed [ MAG_IN_W:0] mag_x;
  logic        [ SPAN_W-1:0] mag_index;
  logic        [TOTAL_W-1:0] total_r   [SPAN];

  cdm_cordic #(
      .DATA_W (MAG_IN_W),
      .ANGLE_W(16),
      .ITER   (16),
      .TAG_W  (SPAN_W)
  ) u_magnitude (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (dump),
      .i_vector(1'b1),
      .i_x     (scale(dump_re)),
      .i_y     (scale(dump_im)),
      .i_angle ('0),
      .i_tag   (dump_index),
      .o_valid (mag_valid),
      .o_x     (mag_x),
      // verilator lint_off PINCONNECTEMPTY
      // Only the magnitude is needed.
      .o_y     (),
      .o_angle (),
      // verilator lint_on PINCONNECTEMPTY
      .o_tag   (mag_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || state_r == SEARCH_IDLE) begin
      for (int index = 0; index < SPAN; index++) begin
        total_r[index] <= '0;
      end
    end else if (mag_valid) begin
      for (int index = 0; index < SPAN; index++) begin
        if (mag_index == SPAN_W'(index)) begin
          total_r[index] <= total_r[index] + TOTAL_W'($unsigned(mag_x));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Best and second
  // ---------------------------------------------------------------------------
  logic [ SPAN_W-1:0] best_index_r;
  logic [TOTAL_W-1:0] best_r;
  logic [TOTAL_W-1:0] second_r;
  logic [TOTAL_W+7:0] best_scaled;
  logic [TOTAL_W+7:0] second_scaled_r;
  logic               pass_test;
  logic [TOTAL_W-1:0] pick_total;

  always_comb begin
    pick_total = '0;
    for (int index = 0; index < SPAN; index++) begin
      if (pick_index_r == SPAN_W'(index)) begin
        pick_total = total_r[index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pick_index_r <= '0;
      best_index_r <= '0;
      best_r       <= '0;
      second_r     <= '0;
    end else if (state_r == SEARCH_PICK) begin
      if (pick_index_r != SPAN_W'(SPAN + 1)) begin
        pick_index_r <= pick_index_r + 1'b1;
      end
      if (pick_index_r < SPAN_W'(SPAN)) begin
        if (pick_total > best_r) begin
          best_r       <= pick_total;
          best_index_r <= pick_index_r;
          second_r     <= best_r;
        end else if (pick_total > second_r) begin
          second_r <= pick_total;
        end
      end
    end else begin
      pick_index_r <= '0;
      best_r       <= '0;
      second_r     <= '0;
    end
  end

  // The ratio comes straight from a register of the control unit, so it is
  // taken into a local register to keep that wire out of the multiply stage.
  // The product is formed from two halves of the ratio and summed in the
  // clock after, which the extra clock of SEARCH_PICK leaves room for.
  localparam int unsigned NIBBLE_W = 4;

  logic [7:0] ratio_r;
  logic [TOTAL_W+NIBBLE_W-1:0] scaled_low_r;
  logic [TOTAL_W+NIBBLE_W-1:0] scaled_high_r;

  always_ff @(posedge i_clk) begin
    ratio_r <= i_int_ratio;
    scaled_low_r <= (TOTAL_W + NIBBLE_W)'(second_r) * (TOTAL_W + NIBBLE_W)'(ratio_r[NIBBLE_W-1:0]);
    scaled_high_r <= (TOTAL_W + NIBBLE_W)'(second_r) * (TOTAL_W + NIBBLE_W)'(ratio_r[7:NIBBLE_W]);
    second_scaled_r <= (TOTAL_W + 8)'(scaled_low_r) + ((TOTAL_W + 8)'(scaled_high_r) << NIBBLE_W);
  end

  assign best_scaled = (TOTAL_W + 8)'(best_r) << 4;
  assign pass_test   = best_scaled > second_scaled_r;

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  logic signed [4:0] found_offset;

  assign found_offset = 5'(best_index_r) - 5'(INT_SEARCH_SPAN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_int_valid  <= 1'b0;
      o_int_word   <= '0;
      o_int_done   <= 1'b0;
      o_int_fail   <= 1'b0;
      o_int_offset <= '0;
    end else begin
      o_int_valid <= 1'b0;
      if (start) begin
        o_int_done <= 1'b0;
        o_int_fail <= 1'b0;
      end
      if (state_r == SEARCH_REPORT) begin
        o_int_done   <= 1'b1;
        o_int_fail   <= !pass_test;
        o_int_offset <= found_offset;
        if (pass_test) begin
          o_int_valid <= 1'b1;
          o_int_word  <= -(NCO_WORD_W'(found_offset) <<< NCO_FRAC_W);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_bin_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_bin_valid |=> !i_bin_valid;
  endproperty
  a_bin_spacing :
  assert property (p_bin_spacing)
  else $error("cdm_acq_int: bins closer than 2 clocks");

  property p_store_depth;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) store_we |-> 32'(ordinal_r) < STORE_DEPTH;
  endproperty
  a_store_depth :
  assert property (p_store_depth)
  else $error("cdm_acq_int: pre-pass longer than the store");
`endif

endmodule
