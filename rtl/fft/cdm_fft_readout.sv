// =============================================================================
// cdm_fft_readout.sv : pilot pre-pass and carrier pass read-out
// =============================================================================

module cdm_fft_readout
  import cdm_pkg::*;
  import cdm_fft_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_start,
    input  mode_e                     i_mode,
    input  logic         [ EXP_W-1:0] i_exponent,
    input  logic                      i_int_search,
    output logic                      o_busy,
    output logic                      o_done,
    output pos_rd_req_t               o_pos_req,
    input  pos_rd_data_t              i_pos_data,
    output logic         [ BANKS-1:0] o_ram_en,
    output bank_addr_t                o_ram_addr  [BANKS],
    input  logic         [WORD_W-1:0] i_ram_rdata [BANKS],
    output logic                      o_bin_valid,
    output bin_beat_t                 o_bin
);

  localparam int unsigned HALF_2K = (K_2K - 1) / 2;
  localparam int unsigned HALF_8K = (K_8K - 1) / 2;
  localparam int unsigned SLOT_W = $clog2(CARRIER_SLOT);
  localparam int unsigned OFFSET_W = 5;

  // ---------------------------------------------------------------------------
  // Pass sequencer
  // ---------------------------------------------------------------------------
  read_state_e                 state_r;
  read_state_e                 state_nxt;
  mode_e                       mode_r;
  logic                        wide_r;
  logic                        right_r;
  logic        [  RIGHT_W-1:0] right_shift_r;
  logic        [   LEFT_W-1:0] left_shift_r;
  logic signed [ NARROW_W-1:0] round_r;
  logic signed [  SCALE_W-1:0] scale;
  logic        [ CP_IDX_W-1:0] index_r;
  logic        [ CP_IDX_W-1:0] index_nxt;
  logic signed [ OFFSET_W-1:0] offset_r;
  logic signed [ OFFSET_W-1:0] offset_nxt;
  logic                        phase_r;
  logic        [   SLOT_W-1:0] slot_r;
  logic        [CARRIER_W-1:0] carrier_r;
  logic        [CARRIER_W-1:0] carrier_nxt;
  logic                        first_pilot_r;
  logic                        first_pilot_nxt;
  logic        [ CP_IDX_W-1:0] last_index;
  logic        [CARRIER_W-1:0] last_carrier;
  logic signed [ OFFSET_W-1:0] first_offset;
  logic signed [ OFFSET_W-1:0] last_offset;
  logic                        last_pilot_beat;
  read_beat_t                  beat;

  assign last_index = (mode_r == MODE_8K) ? CP_IDX_W'(CP_COUNT_8K - 1) : CP_IDX_W'(CP_COUNT_2K - 1);
  assign last_carrier = (mode_r == MODE_8K) ? CARRIER_W'(K_8K - 1) : CARRIER_W'(K_2K - 1);
  assign first_offset = wide_r ? -OFFSET_W'(INT_SEARCH_SPAN) : '0;
  assign last_offset = wide_r ? OFFSET_W'(INT_SEARCH_SPAN) : '0;
  assign last_pilot_beat = (index_r == last_index) && (offset_r == last_offset);

  assign scale = (i_mode == MODE_8K) ? SCALE_W'(SCALE_SHIFT_8K) - SCALE_W'(i_exponent)
                                     : SCALE_W'(SCALE_SHIFT_2K) - SCALE_W'(i_exponent);

  always_comb begin
    state_nxt       = state_r;
    index_nxt       = index_r;
    offset_nxt      = offset_r;
    carrier_nxt     = carrier_r;
    first_pilot_nxt = first_pilot_r;
    beat            = '0;

    unique case (state_r)
      READ_IDLE: begin
        if (i_start) begin
          state_nxt       = READ_PILOT;
          index_nxt       = '0;
          offset_nxt      = i_int_search ? -OFFSET_W'(INT_SEARCH_SPAN) : '0;
          first_pilot_nxt = 1'b1;
        end
      end

      // The position of index_r is requested on the odd clock and used on the even
      READ_PILOT: begin
        if (!phase_r) begin
          beat.valid      = 1'b1;
          beat.pass       = PASS_PILOT;
          beat.first      = first_pilot_r;
          beat.last       = last_pilot_beat;
          beat.carrier    = BIN_W'(i_pos_data) + BIN_W'(offset_r);
          first_pilot_nxt = 1'b0;
          if (offset_r == last_offset) begin
            offset_nxt = first_offset;
            index_nxt  = index_r + 1'b1;
          end else begin
            offset_nxt = offset_r + 1'b1;
          end
          if (last_pilot_beat) begin
            state_nxt   = READ_CARRIER;
            index_nxt   = '0;
            carrier_nxt = '0;
          end
        end
      end

      READ_CARRIER: begin
        if (slot_r == '0) begin
          beat.valid   = 1'b1;
          beat.pass    = PASS_CARRIER;
          beat.first   = (carrier_r == '0);
          beat.last    = (carrier_r == last_carrier);
          beat.carrier = BIN_W'(carrier_r);
          carrier_nxt  = carrier_r + 1'b1;
          if (carrier_r == last_carrier) begin
            state_nxt = READ_FINISH;
          end
        end
      end

      READ_FINISH: begin
        if (o_done) begin
          state_nxt = READ_IDLE;
        end
      end

      default: state_nxt = READ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r       <= READ_IDLE;
      mode_r        <= MODE_2K;
      wide_r        <= 1'b0;
      right_r       <= 1'b0;
      right_shift_r <= '0;
      left_shift_r  <= '0;
      round_r       <= '0;
      index_r       <= '0;
      offset_r      <= '0;
      phase_r       <= 1'b1;
      slot_r        <= '0;
      carrier_r     <= '0;
      first_pilot_r <= 1'b0;
    end else begin
      if (i_start && (state_r == READ_IDLE)) begin
        mode_r <= i_mode;
        wide_r <= i_int_search;
        right_r <= (scale > 0);
        right_shift_r <= RIGHT_W'(scale);
        left_shift_r <= LEFT_W'(-scale);
        round_r <= (scale > 0) ? NARROW_W'(1) <<< (scale - 1) : '0;
      end
      state_r       <= state_nxt;
      index_r       <= index_nxt;
      offset_r      <= offset_nxt;
      carrier_r     <= carrier_nxt;
      first_pilot_r <= first_pilot_nxt;
      phase_r       <= (state_r == READ_PILOT) ? !phase_r : 1'b1;
      slot_r        <= (state_r == READ_CARRIER) ? slot_r + 1'b1 : SLOT_W'(CARRIER_SLOT - 1);
    end
  end

  assign o_busy = (state_r != READ_IDLE);

  assign o_pos_req.mode = mode_r;
  assign o_pos_req.list = LIST_CONTINUAL;
  assign o_pos_req.index = index_r;

  // ---------------------------------------------------------------------------
  // Bin address
  // ---------------------------------------------------------------------------
  // Carrier k sits at bin (k - (K-1)/2) modulo Nu. Widened pilots below 0 or
  // above K-1 wrap the same way.
  read_beat_t beat_r;
  read_beat_t address_beat_r;
  read_beat_t read_beat_r;
  read_beat_t scale_beat_r;
  pos_t       centred;
  pos_t       bin;
  pos_t       bin_pos;
  bank_t      read_bank_r;
  bank_addr_t read_addr_r;
  bank_t      data_bank_r;

  assign centred = (mode_r == MODE_8K) ? pos_t'(beat_r.carrier) - pos_t'(HALF_8K)
                                       : pos_t'(beat_r.carrier) - pos_t'(HALF_2K);
  assign bin = (mode_r == MODE_8K) ? centred : centred & pos_t'(NU_2K - 1);
  assign bin_pos = bin_position(mode_r, bin);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_r         <= '0;
      address_beat_r <= '0;
      read_beat_r    <= '0;
      scale_beat_r   <= '0;
    end else begin
      beat_r         <= beat;
      address_beat_r <= beat_r;
      read_beat_r    <= address_beat_r;
      scale_beat_r   <= read_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_bank_r <= bank_of(bin_pos);
    read_addr_r <= addr_of(bin_pos);
    data_bank_r <= read_bank_r;
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      o_ram_en[bank]   = address_beat_r.valid && (read_bank_r == bank_t'(bank));
      o_ram_addr[bank] = read_addr_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Fixed output scale
  // ---------------------------------------------------------------------------
  // The stored bin is DFT * 2^-exponent. It leaves as DFT * 2^-S, rounded and
  // saturated, with S from the mode.
  cplx_t                    stored;
  logic signed [WIDE_W-1:0] wide_re_r;
  logic signed [WIDE_W-1:0] wide_im_r;
  logic                     bin_valid_r;
  bin_beat_t                bin_r;

  assign stored = cplx_t'(i_ram_rdata[data_bank_r]);

  always_ff @(posedge i_clk) begin
    wide_re_r     <= rescale(stored.re, right_r, right_shift_r, left_shift_r, round_r);
    wide_im_r     <= rescale(stored.im, right_r, right_shift_r, left_shift_r, round_r);
    bin_r.data.re <= saturate(wide_re_r);
    bin_r.data.im <= saturate(wide_im_r);
    bin_r.pass    <= scale_beat_r.pass;
    bin_r.first   <= scale_beat_r.first;
    bin_r.last    <= scale_beat_r.last;
    bin_r.carrier <= scale_beat_r.carrier;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bin_valid_r <= 1'b0;
    end else begin
      bin_valid_r <= scale_beat_r.valid;
    end
  end

  assign o_bin       = bin_r;

  assign o_bin_valid = bin_valid_r;
  assign o_done      = bin_valid_r && (bin_r.pass == PASS_CARRIER) && bin_r.last;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_pilot_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_bin_valid |=> !o_bin_valid;
  endproperty
  a_pilot_spacing :
  assert property (p_pilot_spacing)
  else $error("cdm_fft_readout: bins closer than two clocks");

  logic [7:0] since_carrier_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      since_carrier_r <= '0;
    end else if (o_bin_valid && o_bin.pass == PASS_CARRIER) begin
      since_carrier_r <= 8'd1;
    end else if (since_carrier_r != '0 && since_carrier_r != '1) begin
      since_carrier_r <= since_carrier_r + 1'b1;
    end
  end

  property p_carrier_slot;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_bin_valid && o_bin.pass == PASS_CARRIER && !o_bin.first)
      |-> (since_carrier_r == 8'(CARRIER_SLOT));
  endproperty
  a_carrier_slot :
  assert property (p_carrier_slot)
  else $error("cdm_fft_readout: carrier beat missed its slot");

  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> (state_r == READ_IDLE);
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle)
  else $error("cdm_fft_readout: start while busy");
`endif

endmodule
