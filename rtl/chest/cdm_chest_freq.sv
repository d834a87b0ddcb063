// =============================================================================
// cdm_chest_freq.sv : centre rotation and frequency interpolation
// =============================================================================

module cdm_chest_freq
  import cdm_pkg::*;
  import cdm_chest_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_grid_valid,
    input  grid_beat_t   i_grid,
    input  logic         i_delay_push,
    input  delay_entry_t i_delay_entry,
    input  logic         i_sym_push,
    input  sym_info_t    i_sym_info,
    input  cfg_req_t     i_cfg_req,
    output cfg_rsp_t     o_cfg_rsp,
    output logic         o_est_valid,
    output est_beat_t    o_est,
    output desc_t        o_est_desc
);

  localparam int unsigned ROT_OUT_W = GRID_W + 1;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned PRODUCT_SHIFT = COEF_FRAC_W - H_FRAC_W;
  localparam int unsigned GAP_W = 6;
  localparam int unsigned DATA_PIPE = 5;
  localparam int unsigned TAG_W = $bits(est_tag_t) + SET_W;
  localparam int unsigned GRID_BUF_W = $clog2(GRID_BUF_DEPTH);
  localparam logic [GRID_PTR_W-1:0] WINDOW = GRID_PTR_W'(TAPS);

  function automatic logic signed [SAMPLE_W-1:0] round_to_sample(
      input logic signed [ROT_OUT_W-1:0] value);
    logic signed [ROT_OUT_W:0] rounded;
    rounded = ((ROT_OUT_W + 1)'(value) + (ROT_OUT_W + 1)'(2 ** (H_FRAC_W - 1))) >>> H_FRAC_W;
    if (rounded > (ROT_OUT_W + 1)'(2 ** (SAMPLE_W - 1) - 1)) begin
      return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    end else if (rounded < -(ROT_OUT_W + 1)'(2 ** (SAMPLE_W - 1))) begin
      return SAMPLE_W'(-(2 ** (SAMPLE_W - 1)));
    end
    return SAMPLE_W'(rounded);
  endfunction

  function automatic logic signed [GRID_W-1:0] saturate_grid(input logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(2 ** (GRID_W - 1) - 1)) begin
      return GRID_W'(2 ** (GRID_W - 1) - 1);
    end else if (value < -ACC_W'(2 ** (GRID_W - 1))) begin
      return GRID_W'(-(2 ** (GRID_W - 1)));
    end
    return GRID_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient bank
  // ---------------------------------------------------------------------------
  logic                     tap_read;
  logic [INTERP_ADDR_W-1:0] tap_addr;
  logic [             31:0] tap_data;
  logic                     centre_valid;
  logic [     CENTRE_W-1:0] centre;

  cdm_chest_coef u_coef (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_tap_read    (tap_read),
      .i_tap_addr    (tap_addr),
      .o_tap_data    (tap_data),
      .i_centre_req  (i_sym_push),
      .i_centre_set  (i_sym_info.set),
      .o_centre_valid(centre_valid),
      .o_centre      (centre),
      .i_cfg_req     (i_cfg_req),
      .o_cfg_rsp     (o_cfg_rsp)
  );

  // ---------------------------------------------------------------------------
  // Symbol queue
  // ---------------------------------------------------------------------------
  sym_info_t                sym_info_r;
  logic      [CENTRE_W-1:0] in_centre_r;
  logic      [CENTRE_W-1:0] sym_centre;
  out_sym_t                 sym_push_entry;
  out_sym_t                 sym_head;
  logic                     sym_empty;
  logic                     sym_full;
  logic                     sym_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_centre_r <= '0;
    end else if (centre_valid) begin
      in_centre_r <= sym_centre;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sym_push) begin
      sym_info_r <= i_sym_info;
    end
  end

  assign sym_push_entry.desc   = sym_info_r.desc;
  assign sym_push_entry.phase  = sym_info_r.phase;
  assign sym_push_entry.set    = sym_info_r.set;
  assign sym_centre = sym_info_r.measured ? sym_info_r.centre : centre;
  assign sym_push_entry.back_centre = -sym_centre;
  assign sym_push_entry.back_common = -sym_info_r.common;

  // verilator lint_off PINCONNECTEMPTY
  // The queue and FIFO counts and the rotators' angle outputs are not needed.
  cdm_fifo #(
      .WIDTH($bits(out_sym_t)),
      .DEPTH(SYM_FIFO_DEPTH)
  ) u_sym_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (centre_valid),
      .i_wdata(sym_push_entry),
      .o_full (sym_full),
      .i_pop  (sym_pop),
      .o_rdata(sym_head),
      .o_empty(sym_empty),
      .o_count()
  );

  // ---------------------------------------------------------------------------
  // Forward rotation onto the set's centre delay
  // ---------------------------------------------------------------------------
  logic                         angle_valid_r;
  grid_t                        angle_value_r;
  logic signed [   ANGLE_W-1:0] forward_angle_r;
  logic                         rotated_valid;
  logic signed [ ROT_OUT_W-1:0] rotated_re;
  logic signed [ ROT_OUT_W-1:0] rotated_im;
  logic                         grid_we_r;
  cplx_t                        grid_wdata_r;
  logic        [GRID_PTR_W-1:0] write_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      angle_valid_r <= 1'b0;
    end else begin
      angle_valid_r <= i_grid_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grid_valid) begin
      angle_value_r   <= i_grid.value;
      forward_angle_r <= ANGLE_W'(i_grid.carrier * in_centre_r);
    end
  end

  cdm_cordic #(
      .DATA_W (GRID_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (16),
      .TAG_W  (1),
      .OUT_W  (ROT_OUT_W)
  ) u_forward (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (angle_valid_r),
      .i_vector(1'b0),
      .i_x     (angle_value_r.re),
      .i_y     (angle_value_r.im),
      .i_angle (forward_angle_r),
      .i_tag   (1'b0),
      .o_valid (rotated_valid),
      .o_x     (rotated_re),
      .o_y     (rotated_im),
      .o_angle (),
      .o_tag   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      grid_we_r   <= 1'b0;
      write_ptr_r <= '0;
    end else begin
      grid_we_r <= rotated_valid;
      if (grid_we_r) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rotated_valid) begin
      grid_wdata_r.re <= round_to_sample(rotated_re);
      grid_wdata_r.im <= round_to_sample(rotated_im);
    end
  end

  // ---------------------------------------------------------------------------
  // Grid buffer and delayed data
  // ---------------------------------------------------------------------------
  logic                          grid_read;
  logic         [GRID_BUF_W-1:0] grid_read_ptr;
  cplx_t                         grid_rdata;
  delay_entry_t                  delay_head;
  logic                          delay_empty;
  logic                          delay_full;
  logic                          delay_pop;

  cdm_ram_1r1w #(
      .DEPTH(GRID_BUF_DEPTH),
      .WIDTH(2 * SAMPLE_W)
  ) u_grid_buffer (
      .i_clk  (i_clk),
      .i_we   (grid_we_r),
      .i_waddr(write_ptr_r[GRID_BUF_W-1:0]),
      .i_wdata(grid_wdata_r),
      .i_re   (grid_read),
      .i_raddr(grid_read_ptr),
      .o_rdata(grid_rdata)
  );

  // verilator lint_off PINCONNECTEMPTY
  // The FIFO count is not needed.
  cdm_fifo #(
      .WIDTH($bits(delay_entry_t)),
      .DEPTH(DELAY_FIFO_DEPTH)
  ) u_delay_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_delay_push),
      .i_wdata(i_delay_entry),
      .o_full (delay_full),
      .i_pop  (delay_pop),
      .o_rdata(delay_head),
      .o_empty(delay_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Output carrier sequencer
  // ---------------------------------------------------------------------------
  // The window holds grid values w0 .. w0 + 15 with w0 = clamp(m - 7, 0, M - 15)
  // for output carrier k = 3m + phi, and position = k - 3 w0 picks the taps.
  out_sym_t                    cur_r;
  logic                        active_r;
  logic     [   CARRIER_W-1:0] out_carrier_r;
  logic     [             1:0] out_phi_r;
  logic     [GRID_INDEX_W-1:0] out_grid_r;
  logic     [GRID_INDEX_W-1:0] window_r;
  logic     [  POSITION_W-1:0] position_r;
  logic     [             3:0] out_mod12_r;
  logic     [  GRID_PTR_W-1:0] window_start_r;
  logic     [       GAP_W-1:0] gap_r;
  logic     [GRID_INDEX_W-1:0] grid_last;
  logic     [   CARRIER_W-1:0] carrier_last;
  logic                        carrier_start;
  logic                        window_step;
  logic                        symbol_done;
  logic     [  GRID_PTR_W-1:0] available;
  cell_e                       out_type;
  logic                        out_scattered;

  assign grid_last    = (cur_r.desc.mode == MODE_8K) ? GRID_INDEX_W'(GRID_LAST_8K)
                                                     : GRID_INDEX_W'(GRID_LAST_2K);
  assign carrier_last = (cur_r.desc.mode == MODE_8K) ? CARRIER_W'(K_8K - 1) : CARRIER_W'(K_2K - 1);
  assign available = write_ptr_r - window_start_r;

  assign carrier_start = active_r && !delay_empty && (available >= WINDOW)
                         && (32'(gap_r) >= CARRIER_SLOT - 1);
  assign window_step   = (out_phi_r == 2'd2) && (out_grid_r + 1'b1 >= GRID_INDEX_W'(WINDOW_BEFORE + 1))
                         && (window_r != grid_last - GRID_INDEX_W'(TAPS - 1));
  assign symbol_done = carrier_start && (out_carrier_r == carrier_last);
  assign sym_pop = !active_r && !sym_empty;
  assign delay_pop = carrier_start;

  assign out_scattered = on_grid(out_mod12_r) && (offset_of(out_mod12_r) == cur_r.phase);

  always_comb begin
    if (delay_head.tps) begin
      out_type = CELL_TPS;
    end else if (delay_head.continual) begin
      out_type = CELL_CONTINUAL;
    end else if (out_scattered) begin
      out_type = CELL_SCATTERED;
    end else begin
      out_type = CELL_DATA;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r       <= 1'b0;
      out_carrier_r  <= '0;
      out_phi_r      <= '0;
      out_grid_r     <= '0;
      window_r       <= '0;
      position_r     <= '0;
      out_mod12_r    <= '0;
      window_start_r <= '0;
      gap_r          <= '0;
    end else begin
      if (carrier_start) begin
        gap_r <= '0;
      end else if (32'(gap_r) < CARRIER_SLOT - 1) begin
        gap_r <= gap_r + 1'b1;
      end

      if (sym_pop) begin
        active_r      <= 1'b1;
        out_carrier_r <= '0;
        out_phi_r     <= '0;
        out_grid_r    <= '0;
        window_r      <= '0;
        position_r    <= '0;
        out_mod12_r   <= '0;
      end else if (carrier_start) begin
        out_carrier_r <= out_carrier_r + 1'b1;
        out_phi_r     <= (out_phi_r == 2'd2) ? 2'd0 : out_phi_r + 1'b1;
        out_grid_r    <= (out_phi_r == 2'd2) ? out_grid_r + 1'b1 : out_grid_r;
        out_mod12_r   <= (out_mod12_r == 4'(PILOT_SPACING - 1)) ? '0 : out_mod12_r + 1'b1;
        if (window_step) begin
          window_r       <= window_r + 1'b1;
          position_r     <= position_r - POSITION_W'(PILOT_GRID - 1);
          window_start_r <= window_start_r + 1'b1;
        end else begin
          position_r <= position_r + 1'b1;
        end
        if (symbol_done) begin
          active_r       <= 1'b0;
          window_start_r <= window_start_r + WINDOW;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sym_pop) begin
      cur_r <= sym_head;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply-accumulate over the window
  // ---------------------------------------------------------------------------
  // Sixteen issue clocks per carrier. Even clocks read a word of two taps,
  // and odd clocks leave the bank to the bus and the centre read.
  logic                          mac_busy_r;
  logic        [TAP_INDEX_W-1:0] mac_index_r;
  logic        [ GRID_BUF_W-1:0] mac_start_r;
  logic        [ POSITION_W-1:0] mac_position_r;
  logic        [      SET_W-1:0] mac_set_r;
  est_tag_t                      carrier_tag_r;
  logic signed [    ANGLE_W-1:0] back_angle_r;
  logic signed [    ANGLE_W-1:0] back_product_r;
  logic signed [    ANGLE_W-1:0] back_common_r;
  logic        [  DATA_PIPE-1:0] data_valid_r;
  logic        [  DATA_PIPE-2:0] data_first_r;
  logic        [  DATA_PIPE-1:0] data_last_r;
  logic                          data_even_r;
  logic        [     COEF_W-1:0] tap_hold_r;
  logic signed [     COEF_W-1:0] tap;
  logic signed [     COEF_W-1:0] tap_r;
  cplx_t                         operand_r;
  logic signed [  PRODUCT_W-1:0] product_re_r;
  logic signed [  PRODUCT_W-1:0] product_im_r;
  logic signed [  PRODUCT_W-1:0] rounded_re;
  logic signed [  PRODUCT_W-1:0] rounded_im;
  logic signed [      ACC_W-1:0] term_re_r;
  logic signed [      ACC_W-1:0] term_im_r;
  logic signed [      ACC_W-1:0] acc_re_r;
  logic signed [      ACC_W-1:0] acc_im_r;
  logic signed [      ACC_W-1:0] term_re;
  logic signed [      ACC_W-1:0] term_im;
  logic                          fir_valid_r;

  assign grid_read     = mac_busy_r;
  assign grid_read_ptr = mac_start_r + GRID_BUF_W'(mac_index_r);
  assign tap_read      = mac_busy_r && !mac_index_r[0];
  assign tap_addr      = {mac_set_r, mac_position_r, mac_index_r[TAP_INDEX_W-1:1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mac_busy_r   <= 1'b0;
      mac_index_r  <= '0;
      data_valid_r <= '0;
      data_first_r <= '0;
      data_last_r  <= '0;
      fir_valid_r  <= 1'b0;
    end else begin
      if (carrier_start) begin
        mac_busy_r  <= 1'b1;
        mac_index_r <= '0;
      end else if (mac_busy_r) begin
        mac_index_r <= mac_index_r + 1'b1;
        if (mac_index_r == TAP_INDEX_W'(TAPS - 1)) begin
          mac_busy_r <= 1'b0;
        end
      end
      data_valid_r <= {data_valid_r[DATA_PIPE-2:0], mac_busy_r};
      data_first_r <= {data_first_r[DATA_PIPE-3:0], mac_busy_r && mac_index_r == '0};
      data_last_r <= {
        data_last_r[DATA_PIPE-2:0], mac_busy_r && mac_index_r == TAP_INDEX_W'(TAPS - 1)
      };
      fir_valid_r <= data_valid_r[DATA_PIPE-1] && data_last_r[DATA_PIPE-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (carrier_start) begin
      mac_start_r             <= window_start_r[GRID_BUF_W-1:0];
      mac_position_r          <= position_r;
      mac_set_r               <= cur_r.set;
      carrier_tag_r.desc      <= cur_r.desc;
      carrier_tag_r.carrier   <= out_carrier_r;
      carrier_tag_r.first     <= (out_carrier_r == '0);
      carrier_tag_r.last      <= (out_carrier_r == carrier_last);
      carrier_tag_r.cell_type <= out_type;
      carrier_tag_r.y         <= delay_head.y;
      back_product_r          <= ANGLE_W'(out_carrier_r * cur_r.back_centre);
      back_common_r           <= ANGLE_W'(cur_r.back_common);
    end
  end

  // The back angle is first used 16 clocks after the carrier starts, so its
  // sum is taken in a stage of its own without an enable.
  always_ff @(posedge i_clk) begin
    back_angle_r <= back_product_r + back_common_r;
  end

  // Stage 1: RAM data and tap, stage 2: products, stage 3: rounding,
  // stage 4: accumulate
  always_ff @(posedge i_clk) begin
    data_even_r <= mac_busy_r && !mac_index_r[0];
    if (data_even_r) begin
      tap_hold_r <= tap_data[2*COEF_W-1:COEF_W];
    end
  end

  assign tap = data_even_r ? tap_data[COEF_W-1:0] : tap_hold_r;

  always_ff @(posedge i_clk) begin
    if (data_valid_r[0]) begin
      tap_r     <= tap;
      operand_r <= grid_rdata;
    end
    if (data_valid_r[1]) begin
      product_re_r <= operand_r.re * tap_r;
      product_im_r <= operand_r.im * tap_r;
    end
  end

  assign rounded_re = product_re_r + PRODUCT_W'(2 ** (PRODUCT_SHIFT - 1));
  assign rounded_im = product_im_r + PRODUCT_W'(2 ** (PRODUCT_SHIFT - 1));
  assign term_re    = ACC_W'(rounded_re >>> PRODUCT_SHIFT);
  assign term_im    = ACC_W'(rounded_im >>> PRODUCT_SHIFT);

  always_ff @(posedge i_clk) begin
    if (data_valid_r[2]) begin
      term_re_r <= term_re;
      term_im_r <= term_im;
    end
    if (data_valid_r[3]) begin
      acc_re_r <= (data_first_r[3] ? '0 : acc_re_r) + term_re_r;
      acc_im_r <= (data_first_r[3] ? '0 : acc_im_r) + term_im_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation back and output
  // ---------------------------------------------------------------------------
  logic                        fir_sat_valid_r;
  grid_t                       fir_sat_r;
  logic                        back_valid;
  logic signed [ROT_OUT_W-1:0] back_re;
  logic signed [ROT_OUT_W-1:0] back_im;
  logic        [    TAG_W-1:0] back_tag_bits;
  est_tag_t                    back_tag;
  logic        [    SET_W-1:0] back_set;

  // verilator lint_off PINCONNECTEMPTY
  // The angle output is not needed.
  cdm_cordic #(
      .DATA_W (GRID_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (16),
      .TAG_W  (TAG_W),
      .OUT_W  (ROT_OUT_W)
  ) u_back (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (fir_sat_valid_r),
      .i_vector(1'b0),
      .i_x     (fir_sat_r.re),
      .i_y     (fir_sat_r.im),
      .i_angle (back_angle_r),
      .i_tag   ({mac_set_r, carrier_tag_r}),
      .o_valid (back_valid),
      .o_x     (back_re),
      .o_y     (back_im),
      .o_angle (),
      .o_tag   (back_tag_bits)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fir_sat_valid_r <= 1'b0;
    end else begin
      fir_sat_valid_r <= fir_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fir_valid_r) begin
      fir_sat_r.re <= saturate_grid(acc_re_r);
      fir_sat_r.im <= saturate_grid(acc_im_r);
    end
  end

  // The set rides with the tag so that every estimate names its own set
  assign back_tag = back_tag_bits[TAG_W-SET_W-1:0];
  assign back_set = back_tag_bits[TAG_W-1-:SET_W];

  // The estimate reads zero until the pilot history is full
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_est_valid <= 1'b0;
    end else begin
      o_est_valid <= back_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (back_valid) begin
      o_est.first      <= back_tag.first;
      o_est.last       <= back_tag.last;
      o_est.carrier    <= back_tag.carrier;
      o_est.cell_type  <= back_tag.cell_type;
      o_est.y          <= back_tag.y;
      o_est.h.re       <= back_tag.desc.est_valid ? round_to_sample(back_re) : '0;
      o_est.h.im       <= back_tag.desc.est_valid ? round_to_sample(back_im) : '0;
      o_est.interp_set <= back_set;
      o_est_desc       <= back_tag.desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_grid_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      grid_we_r |-> (32'(GRID_PTR_W'(write_ptr_r - window_start_r)) < GRID_BUF_DEPTH);
  endproperty
  a_grid_room :
  assert property (p_grid_room)
  else $error("cdm_chest_freq: grid buffer overrun");

  property p_delay_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_delay_push |-> !delay_full;
  endproperty
  a_delay_room :
  assert property (p_delay_room)
  else $error("cdm_chest_freq: delay FIFO overrun");

  property p_sym_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) centre_valid |-> !sym_full;
  endproperty
  a_sym_room :
  assert property (p_sym_room)
  else $error("cdm_chest_freq: symbol queue overrun");

  property p_position_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      carrier_start |-> 32'(position_r) < POSITIONS;
  endproperty
  a_position_range :
  assert property (p_position_range)
  else $error("cdm_chest_freq: tap position out of the table");

  property p_output_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_est_valid |=> !o_est_valid [* (CARRIER_SLOT - 1)];
  endproperty
  a_output_spacing :
  assert property (p_output_spacing)
  else $error("cdm_chest_freq: estimates closer than one carrier slot");
`endif

endmodule
