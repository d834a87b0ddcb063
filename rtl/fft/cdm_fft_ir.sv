// =============================================================================
// cdm_fft_ir.sv : impulse-response memory, request and read-back
// =============================================================================

module cdm_fft_ir
  import cdm_pkg::*;
  import cdm_fft_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_req_valid,
    input  ir_req_beat_t               i_req,
    input  desc_t                      i_req_desc,
    input  logic                       i_symbol_done,
    output logic                       o_start,
    output mode_e                      o_mode,
    output mag_t                       o_input_max,
    output logic                       o_transform,
    input  logic                       i_done,
    input  logic         [  EXP_W-1:0] i_exponent,
    input  logic         [  BANKS-1:0] i_engine_en,
    input  logic         [  BANKS-1:0] i_engine_we,
    input  bank_addr_t                 i_engine_addr [BANKS],
    input  logic         [ WORD_W-1:0] i_engine_wdata[BANKS],
    output logic         [ WORD_W-1:0] o_engine_rdata[BANKS],
    output logic                       o_ir_valid,
    output ir_beat_t                   o_ir,
    output desc_t                      o_ir_desc,
    output logic         [COUNT_W-1:0] o_drop_count
);

  // ---------------------------------------------------------------------------
  // Request capture
  // ---------------------------------------------------------------------------
  // The request is stored conjugated, so the forward engine yields the
  // conjugate of the inverse transform. A first beat is taken only while the
  // memory is free, and the beats that follow only while that request fills.
  ir_state_e state_r;
  ir_state_e state_nxt;
  mode_e     mode_r;
  desc_t     desc_r;
  logic      accept;
  logic      write_valid_r;
  logic      write_last_r;
  tap_t      write_pos_r;
  cplx_t     write_data_r;
  mag_t      write_mag_r;
  mag_t      input_max_r;
  logic      read_done;

  assign accept = i_req_valid && (i_req.first ? (state_r == IR_IDLE || state_r == IR_FILL)
                                              : (state_r == IR_FILL));

  // ---------------------------------------------------------------------------
  // Dropped requests
  // ---------------------------------------------------------------------------
  // A request whose first beat finds the memory busy is dropped whole and
  // counted once. Its later beats fail the accept test on their own.
  logic               drop_first;
  logic               dropping_r;
  logic [COUNT_W-1:0] drop_count_r;

  assign drop_first = i_req_valid && i_req.first && !accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      dropping_r   <= 1'b0;
      drop_count_r <= '0;
    end else begin
      if (drop_first) begin
        dropping_r   <= !i_req.last;
        drop_count_r <= drop_count_r + 1'b1;
      end else if (i_req_valid && (i_req.first || i_req.last)) begin
        dropping_r <= 1'b0;
      end
    end
  end

  assign o_drop_count = drop_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_valid_r <= 1'b0;
      write_last_r  <= 1'b0;
      write_pos_r   <= '0;
      write_data_r  <= '0;
      write_mag_r   <= '0;
      input_max_r   <= '0;
      mode_r        <= MODE_2K;
      desc_r        <= '0;
    end else begin
      write_valid_r <= accept;
      if (accept) begin
        write_last_r    <= i_req.last;
        write_pos_r     <= i_req.addr;
        write_data_r.re <= i_req.data.re;
        write_data_r.im <= -i_req.data.im;
        write_mag_r     <= magnitude(i_req.data);
      end
      if (accept && i_req.first) begin
        mode_r      <= i_req_desc.mode;
        desc_r      <= i_req_desc;
        input_max_r <= '0;
      end else if (write_valid_r && (write_mag_r > input_max_r)) begin
        input_max_r <= write_mag_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory state
  // ---------------------------------------------------------------------------
  logic [IR_BANK_ADDR_W-1:0] clear_addr_r;
  logic                      clear_end;

  assign clear_end = (clear_addr_r == IR_BANK_ADDR_W'(IR_BANK_DEPTH - 1));

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      IR_CLEAR: begin
        if (clear_end) begin
          state_nxt = IR_IDLE;
        end
      end
      IR_IDLE: begin
        if (accept) begin
          state_nxt = IR_FILL;
        end
      end
      IR_FILL: begin
        if (write_valid_r && write_last_r) begin
          state_nxt = IR_READY;
        end
      end
      IR_READY: begin
        if (i_symbol_done) begin
          state_nxt = IR_TRANSFORM;
        end
      end
      IR_TRANSFORM: begin
        if (i_done) begin
          state_nxt = IR_READ;
        end
      end
      IR_READ: begin
        if (read_done) begin
          state_nxt = IR_IDLE;
        end
      end
      default: state_nxt = IR_CLEAR;
    endcase
  end

  // The whole memory is cleared after reset and flush, because its contents
  // are unknown and a read-back cut short leaves taps behind the padding.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r      <= IR_CLEAR;
      clear_addr_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == IR_CLEAR) begin
        clear_addr_r <= clear_addr_r + 1'b1;
      end
    end
  end

  assign o_start     = (state_r == IR_READY) && i_symbol_done;
  assign o_mode      = mode_r;
  assign o_input_max = input_max_r;
  assign o_transform = (state_r == IR_TRANSFORM);

  // ---------------------------------------------------------------------------
  // Read-back
  // ---------------------------------------------------------------------------
  // Tap t is bin 2t of the Nu-point layout. A tap is read on one clock and
  // its word written to zero on the next, so a tap leaves every 2 clocks.
  logic                       issue_phase_r;
  tap_t                       tap_r;
  tap_t                       last_tap;
  logic                       right_r;
  logic        [ RIGHT_W-1:0] right_shift_r;
  logic        [  LEFT_W-1:0] left_shift_r;
  logic signed [NARROW_W-1:0] round_r;
  logic signed [ SCALE_W-1:0] scale;
  pos_t                       tap_pos;

  assign last_tap = (mode_r == MODE_8K) ? tap_t'(NU_8K / 2 - 1) : tap_t'(NU_2K / 2 - 1);
  assign scale    = (mode_r == MODE_8K) ? SCALE_W'(IR_SHIFT_8K) - SCALE_W'(i_exponent)
                                        : SCALE_W'(IR_SHIFT_2K) - SCALE_W'(i_exponent);
  assign tap_pos = bin_position(mode_r, pos_t'({tap_r, 1'b0}));

  logic issued_all_r;
  logic read_valid_r;
  logic read_first_r;
  logic read_last_r;
  tap_t read_tap_r;
  bank_t read_bank_r;
  logic [IR_BANK_ADDR_W-1:0] read_addr_r;
  logic zero_valid_r;
  logic zero_first_r;
  logic zero_last_r;
  tap_t zero_tap_r;
  bank_t zero_bank_r;
  logic [IR_BANK_ADDR_W-1:0] zero_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_phase_r <= 1'b0;
      tap_r         <= '0;
      issued_all_r  <= 1'b0;
      read_valid_r  <= 1'b0;
      zero_valid_r  <= 1'b0;
      right_r       <= 1'b0;
      right_shift_r <= '0;
      left_shift_r  <= '0;
      round_r       <= '0;
    end else begin
      if (i_done && (state_r == IR_TRANSFORM)) begin
        right_r       <= (scale > 0);
        right_shift_r <= RIGHT_W'(scale);
        left_shift_r  <= LEFT_W'(-scale);
        round_r       <= (scale > 0) ? NARROW_W'(1) <<< (scale - 1) : '0;
        tap_r         <= '0;
        issued_all_r  <= 1'b0;
      end
      issue_phase_r <= (state_r == IR_READ) ? !issue_phase_r : 1'b0;
      read_valid_r  <= (state_r == IR_READ) && !issue_phase_r && !issued_all_r;
      if ((state_r == IR_READ) && !issue_phase_r && !issued_all_r) begin
        tap_r        <= tap_r + 1'b1;
        issued_all_r <= (tap_r == last_tap);
      end
      zero_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_first_r <= (tap_r == '0);
    read_last_r  <= (tap_r == last_tap);
    read_tap_r   <= tap_r;
    read_bank_r  <= bank_of(tap_pos);
    read_addr_r  <= IR_BANK_ADDR_W'(addr_of(tap_pos));
    zero_first_r <= read_first_r;
    zero_last_r  <= read_last_r;
    zero_tap_r   <= read_tap_r;
    zero_bank_r  <= read_bank_r;
    zero_addr_r  <= read_addr_r;
  end

  assign read_done = zero_valid_r && zero_last_r;

  // ---------------------------------------------------------------------------
  // Memory banks
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] ram_rdata[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                      ram_en;
    logic                      ram_we;
    logic [IR_BANK_ADDR_W-1:0] ram_addr;
    logic [        WORD_W-1:0] ram_wdata;

    always_comb begin
      ram_en    = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = '0;
      ram_wdata = '0;
      unique case (state_r)
        IR_CLEAR: begin
          ram_en   = 1'b1;
          ram_we   = 1'b1;
          ram_addr = clear_addr_r;
        end
        IR_TRANSFORM: begin
          ram_en    = i_engine_en[bank];
          ram_we    = i_engine_we[bank];
          ram_addr  = IR_BANK_ADDR_W'(i_engine_addr[bank]);
          ram_wdata = i_engine_wdata[bank];
        end
        IR_READ: begin
          ram_en   = (read_valid_r && (read_bank_r == bank_t'(bank)))
                     || (zero_valid_r && (zero_bank_r == bank_t'(bank)));
          ram_we = zero_valid_r;
          ram_addr = zero_valid_r ? zero_addr_r : read_addr_r;
        end
        default: begin
          ram_en    = write_valid_r && (bank_of(pos_t'(write_pos_r)) == bank_t'(bank));
          ram_we    = 1'b1;
          ram_addr  = IR_BANK_ADDR_W'(addr_of(pos_t'(write_pos_r)));
          ram_wdata = write_data_r;
        end
      endcase
    end

    cdm_ram_sp #(
        .DEPTH(IR_BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata[bank])
    );
  end

  assign o_engine_rdata = ram_rdata;

  // ---------------------------------------------------------------------------
  // Fixed output scale
  // ---------------------------------------------------------------------------
  // The stored word is the conjugate of the inverse DFT times 2^-exponent.
  // The conjugate is taken after the symmetric saturation, which keeps the
  // read clock to the shift and the rounding add.
  cplx_t                    stored;
  logic                     scale_valid_r;
  logic signed [WIDE_W-1:0] wide_re_r;
  logic signed [WIDE_W-1:0] wide_im_r;
  logic                     scale_first_r;
  logic                     scale_last_r;
  tap_t                     scale_tap_r;
  logic                     ir_valid_r;
  ir_beat_t                 ir_r;

  assign stored = cplx_t'(ram_rdata[zero_bank_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      scale_valid_r <= 1'b0;
      ir_valid_r    <= 1'b0;
    end else begin
      scale_valid_r <= zero_valid_r;
      ir_valid_r    <= scale_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wide_re_r     <= rescale(stored.re, right_r, right_shift_r, left_shift_r, round_r);
    wide_im_r     <= rescale(stored.im, right_r, right_shift_r, left_shift_r, round_r);
    scale_first_r <= zero_first_r;
    scale_last_r  <= zero_last_r;
    scale_tap_r   <= zero_tap_r;
    ir_r.first    <= scale_first_r;
    ir_r.last     <= scale_last_r;
    ir_r.tap      <= scale_tap_r;
    ir_r.data.re  <= saturate(wide_re_r);
    ir_r.data.im  <= -saturate(wide_im_r);
  end

  assign o_ir_valid = ir_valid_r;
  assign o_ir       = ir_r;
  assign o_ir_desc  = desc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A beat after the first belongs to the request being filled or to one
  // whose first beat was dropped
  property p_drop_whole;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_req_valid && !i_req.first |-> (state_r == IR_FILL) || dropping_r;
  endproperty
  a_drop_whole :
  assert property (p_drop_whole)
  else $error("cdm_fft_ir: request beat outside its request");

  property p_no_write_in_use;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    write_valid_r |-> !(state_r == IR_READY || state_r == IR_TRANSFORM || state_r == IR_READ);
  endproperty
  a_no_write_in_use :
  assert property (p_no_write_in_use)
  else $error("cdm_fft_ir: memory written while transformed or read");

  property p_request_in_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_req_valid && i_req.first) |-> (i_req.addr == '0);
  endproperty
  a_request_in_range :
  assert property (p_request_in_range)
  else $error("cdm_fft_ir: request does not start at address 0");

  property p_request_addr;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (write_valid_r) |-> (32'(write_pos_r) < ((mode_r == MODE_8K) ? NU_8K / 2 : NU_2K / 2));
  endproperty
  a_request_addr :
  assert property (p_request_addr)
  else $error("cdm_fft_ir: request address beyond the transform");

  property p_engine_owner;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (state_r != IR_TRANSFORM) |-> (i_done == 1'b0);
  endproperty
  a_engine_owner :
  assert property (p_engine_owner)
  else $error("cdm_fft_ir: transform done outside the transform state");

  property p_tap_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_ir_valid |=> !o_ir_valid;
  endproperty
  a_tap_spacing :
  assert property (p_tap_spacing)
  else $error("cdm_fft_ir: taps closer than two clocks");
`endif

endmodule
