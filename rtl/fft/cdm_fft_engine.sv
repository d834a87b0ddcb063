// =============================================================================
// cdm_fft_engine.sv : in-place radix-4/2 transform sequencer
// =============================================================================

module cdm_fft_engine
  import cdm_pkg::*;
  import cdm_fft_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_start,
    input  logic                    i_half,
    input  mode_e                   i_mode,
    input  mag_t                    i_input_max,
    output logic                    o_busy,
    output logic                    o_done,
    output logic       [ EXP_W-1:0] o_exponent,
    output logic       [ BANKS-1:0] o_ram_en,
    output logic       [ BANKS-1:0] o_ram_we,
    output bank_addr_t              o_ram_addr [BANKS],
    output logic       [WORD_W-1:0] o_ram_wdata[BANKS],
    input  logic       [WORD_W-1:0] i_ram_rdata[BANKS]
);

  // Clocks from a group's read to its write, odd so reads and writes alternate
  localparam int unsigned WRITE_DELAY = 11;
  localparam int unsigned DRAIN_CLOCKS = WRITE_DELAY + 3;

  // ---------------------------------------------------------------------------
  // Stage sequencer
  // ---------------------------------------------------------------------------
  engine_state_e               state_r;
  engine_state_e               state_nxt;
  mode_e                       mode_r;
  logic                        half_r;
  logic          [STAGE_W-1:0] stage_r;
  logic          [STAGE_W-1:0] stage_nxt;
  logic          [GROUP_W-1:0] group_r;
  logic          [GROUP_W-1:0] group_nxt;
  logic                        issue_phase_r;
  logic                        issue_phase_nxt;
  logic          [        3:0] drain_r;
  logic          [        3:0] drain_nxt;
  logic          [SHIFT_W-1:0] shift_r;
  logic          [SHIFT_W-1:0] shift_nxt;
  logic          [  EXP_W-1:0] exponent_r;
  logic          [  EXP_W-1:0] exponent_nxt;
  logic                        done_nxt;
  logic                        done_r;
  logic                        issue;
  logic                        last_group;
  logic                        last_stage;
  logic                        radix2;
  mag_t                        stage_level_r;

  assign issue = (state_r == ENGINE_ISSUE) && !issue_phase_r;

  // A half-size transform skips the radix-2 stage and covers the positions
  // with the top bit clear, which form a DFT of Nu/2 points on their own.
  always_comb begin
    if (half_r) begin
      last_group = (mode_r == MODE_8K) ? (group_r == GROUP_W'(NU_8K / 8 - 1))
                                       : (group_r == GROUP_W'(NU_2K / 8 - 1));
    end else begin
      last_group = (mode_r == MODE_8K) ? (group_r == GROUP_W'(NU_8K / 4 - 1))
                                       : (group_r == GROUP_W'(NU_2K / 4 - 1));
    end
  end

  assign last_stage = (mode_r == MODE_8K) ? (stage_r == STAGE_W'(LAST_STAGE_8K))
                                          : (stage_r == STAGE_W'(LAST_STAGE_2K));
  assign radix2 = (stage_r == '0);

  always_comb begin
    state_nxt       = state_r;
    stage_nxt       = stage_r;
    group_nxt       = group_r;
    issue_phase_nxt = issue_phase_r;
    drain_nxt       = drain_r;
    shift_nxt       = shift_r;
    exponent_nxt    = exponent_r;
    done_nxt        = 1'b0;

    unique case (state_r)
      ENGINE_IDLE: begin
        if (i_start) begin
          state_nxt       = ENGINE_ISSUE;
          stage_nxt       = i_half ? STAGE_W'(1) : '0;
          group_nxt       = '0;
          issue_phase_nxt = 1'b0;
          shift_nxt       = block_shift(i_input_max, !i_half);
          exponent_nxt    = EXP_W'(block_shift(i_input_max, !i_half));
        end
      end

      ENGINE_ISSUE: begin
        issue_phase_nxt = !issue_phase_r;
        if (issue) begin
          group_nxt = group_r + 1'b1;
          if (last_group) begin
            state_nxt = ENGINE_DRAIN;
            drain_nxt = 4'(DRAIN_CLOCKS);
          end
        end
      end

      ENGINE_DRAIN: begin
        drain_nxt = drain_r - 1'b1;
        if (drain_r == '0) begin
          if (last_stage) begin
            state_nxt = ENGINE_IDLE;
            done_nxt  = 1'b1;
          end else begin
            state_nxt       = ENGINE_ISSUE;
            stage_nxt       = stage_r + 1'b1;
            group_nxt       = '0;
            issue_phase_nxt = 1'b0;
            shift_nxt       = block_shift(stage_level_r, 1'b0);
            exponent_nxt    = exponent_r + EXP_W'(block_shift(stage_level_r, 1'b0));
          end
        end
      end

      default: state_nxt = ENGINE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r       <= ENGINE_IDLE;
      mode_r        <= MODE_2K;
      half_r        <= 1'b0;
      stage_r       <= '0;
      group_r       <= '0;
      issue_phase_r <= 1'b0;
      drain_r       <= '0;
      shift_r       <= '0;
      exponent_r    <= '0;
      done_r        <= 1'b0;
    end else begin
      if (i_start && (state_r == ENGINE_IDLE)) begin
        mode_r <= i_mode;
        half_r <= i_half;
      end
      state_r       <= state_nxt;
      stage_r       <= stage_nxt;
      group_r       <= group_nxt;
      issue_phase_r <= issue_phase_nxt;
      drain_r       <= drain_nxt;
      shift_r       <= shift_nxt;
      exponent_r    <= exponent_nxt;
      done_r        <= done_nxt;
    end
  end

  assign o_busy     = (state_r != ENGINE_IDLE);
  assign o_done     = done_r;
  assign o_exponent = exponent_r;

  // ---------------------------------------------------------------------------
  // Group positions
  // ---------------------------------------------------------------------------
  // A radix-4 group holds the four values of the stage digit. A radix-2 group
  // holds two pairs on the top bit, its base and base + 2, so that the four
  // words still fall in four banks.
  function automatic void group_positions(input mode_e mode, input logic [STAGE_W-1:0] stage,
                                          input logic [GROUP_W-1:0] group, output pos_t pos[BANKS]);
    pos_t        base;
    pos_t        low_mask;
    pos_t        half;
    int unsigned low_bit;
    int unsigned log2_nu;
    log2_nu = (mode == MODE_8K) ? LOG2_NU_8K : LOG2_NU_2K;
    if (stage == '0) begin
      half   = pos_t'(1) << (log2_nu - 1);
      base   = pos_t'({group[GROUP_W-1:1], 1'b0, group[0]});
      pos[0] = base;
      pos[1] = base + pos_t'(2);
      pos[2] = base + half;
      pos[3] = base + half + pos_t'(2);
    end else begin
      low_bit  = log2_nu - 1 - 2 * int'(stage);
      low_mask = (pos_t'(1) << low_bit) - 1'b1;
      base     = ((pos_t'(group) & ~low_mask) << 2) | (pos_t'(group) & low_mask);
      for (int slot = 0; slot < BANKS; slot++) begin
        pos[slot] = base + (pos_t'(slot) << low_bit);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Issue pipeline
  // ---------------------------------------------------------------------------
  pos_t                      issue_pos     [      BANKS];
  pos_t                      gen_pos_r     [      BANKS];
  logic                      gen_valid_r;
  logic       [ GROUP_W-1:0] gen_group_r;
  logic       [TW_EXP_W-1:0] exponent_tw_r [      BANKS];
  logic                      read_valid_r;
  bank_addr_t                read_addr_r   [      BANKS];
  bank_t                     read_bank_r   [      BANKS];
  logic                      rdata_valid_r;
  bank_t                     rdata_bank_r  [      BANKS];
  logic       [ GROUP_W-1:0] group_delay_r [WRITE_DELAY];

  always_comb begin
    group_positions(mode_r, stage_r, group_r, issue_pos);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      gen_valid_r   <= 1'b0;
      read_valid_r  <= 1'b0;
      rdata_valid_r <= 1'b0;
    end else begin
      gen_valid_r   <= issue;
      read_valid_r  <= gen_valid_r;
      rdata_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    gen_pos_r    <= issue_pos;
    gen_group_r  <= group_r;
    rdata_bank_r <= read_bank_r;
    if (gen_valid_r) begin
      for (int slot = 0; slot < BANKS; slot++) begin
        exponent_tw_r[slot]                   <= twiddle_exponent(mode_r, stage_r, gen_pos_r[slot]);
        read_addr_r[bank_of(gen_pos_r[slot])] <= addr_of(gen_pos_r[slot]);
        read_bank_r[slot]                     <= bank_of(gen_pos_r[slot]);
      end
    end
    group_delay_r[0] <= gen_group_r;
    for (int index = 1; index < WRITE_DELAY; index++) begin
      group_delay_r[index] <= group_delay_r[index-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddles, two per clock
  // ---------------------------------------------------------------------------
  // Half 0 (slots 0 and 1) is looked up in the read clock and half 1 in the
  // clock after, so each arrives with its half at the multiplier.
  logic  [TW_EXP_W-1:0] twiddle_exponent_sel[    2];
  tw_t                  twiddle             [    2];
  logic                 bypass              [BANKS];
  cplx_t                slot_data           [BANKS];

  for (genvar lane = 0; lane < 2; lane++) begin : g_twiddle
    assign twiddle_exponent_sel[lane] = read_valid_r ? exponent_tw_r[lane] : exponent_tw_r[2+lane];

    cdm_fft_twiddle u_twiddle (
        .i_clk     (i_clk),
        .i_exponent(twiddle_exponent_sel[lane]),
        .o_twiddle (twiddle[lane])
    );
  end

  always_comb begin
    for (int slot = 0; slot < BANKS; slot++) begin
      bypass[slot]    = (exponent_tw_r[slot] == '0);
      slot_data[slot] = cplx_t'(i_ram_rdata[rdata_bank_r[slot]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  logic result_valid;
  cplx_t result[BANKS];

  cdm_fft_butterfly u_butterfly (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_radix2 (radix2),
      .i_shift  (shift_r),
      .i_valid  (rdata_valid_r),
      .i_slot   (slot_data),
      .i_bypass (bypass),
      .i_twiddle(twiddle),
      .o_valid  (result_valid),
      .o_data   (result)
  );

  // ---------------------------------------------------------------------------
  // Write back in place
  // ---------------------------------------------------------------------------
  pos_t                    write_pos     [BANKS];
  logic                    write_valid_r;
  bank_addr_t              write_addr_r  [BANKS];
  logic       [WORD_W-1:0] write_data_r  [BANKS];

  always_comb begin
    group_positions(mode_r, stage_r, group_delay_r[WRITE_DELAY-1], write_pos);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= result_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < BANKS; slot++) begin
      write_addr_r[bank_of(write_pos[slot])] <= addr_of(write_pos[slot]);
      write_data_r[bank_of(write_pos[slot])] <= result[slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage level
  // ---------------------------------------------------------------------------
  // The stage shift compares the largest magnitude with powers of two only,
  // so the OR of all magnitudes, which has the same leading one, serves in
  // its place and needs no compare. The magnitude takes two clocks, the
  // absolute values and then both ordered sums beside their compare.
  logic                max_valid_r;
  logic [SAMPLE_W-1:0] abs_re_r    [BANKS];
  logic [SAMPLE_W-1:0] abs_im_r    [BANKS];
  mag_t                word_mag_r  [BANKS];
  mag_t                group_level;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < BANKS; slot++) begin
      abs_re_r[slot] <= result[slot].re[SAMPLE_W-1] ? SAMPLE_W'(-result[slot].re)
                                                    : SAMPLE_W'(result[slot].re);
      abs_im_r[slot] <= result[slot].im[SAMPLE_W-1] ? SAMPLE_W'(-result[slot].im)
                                                    : SAMPLE_W'(result[slot].im);
      word_mag_r[slot] <= magnitude_of_abs(abs_re_r[slot], abs_im_r[slot]);
    end
  end

  always_comb begin
    group_level = '0;
    for (int slot = 0; slot < BANKS; slot++) begin
      group_level = group_level | word_mag_r[slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      max_valid_r   <= 1'b0;
      stage_level_r <= '0;
    end else begin
      max_valid_r <= write_valid_r;
      if (state_r == ENGINE_DRAIN && drain_r == '0) begin
        stage_level_r <= '0;
      end else if (max_valid_r) begin
        stage_level_r <= stage_level_r | group_level;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      o_ram_en[bank]    = read_valid_r || write_valid_r;
      o_ram_we[bank]    = write_valid_r;
      o_ram_addr[bank]  = write_valid_r ? write_addr_r[bank] : read_addr_r[bank];
      o_ram_wdata[bank] = write_data_r[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_read_write_apart;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) !(read_valid_r && write_valid_r);
  endproperty
  a_read_write_apart :
  assert property (p_read_write_apart)
  else $error("cdm_fft_engine: read and write in the same clock");

  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> (state_r == ENGINE_IDLE);
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle)
  else $error("cdm_fft_engine: start while busy");

  property p_pipeline_empty_at_stage_end;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (state_r == ENGINE_DRAIN && drain_r == '0) |-> !(gen_valid_r || read_valid_r || rdata_valid_r
      || result_valid || write_valid_r || max_valid_r);
  endproperty
  a_pipeline_empty_at_stage_end :
  assert property (p_pipeline_empty_at_stage_end)
  else $error("cdm_fft_engine: stage ended with groups in flight");

  // Every group's four words sit in four banks
  property p_banks_distinct;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    read_valid_r |-> (read_bank_r[0] != read_bank_r[1]) && (read_bank_r[0] != read_bank_r[2])
      && (read_bank_r[0] != read_bank_r[3]) && (read_bank_r[1] != read_bank_r[2])
      && (read_bank_r[1] != read_bank_r[3]) && (read_bank_r[2] != read_bank_r[3]);
  endproperty
  a_banks_distinct :
  assert property (p_banks_distinct)
  else $error("cdm_fft_engine: bank conflict in a group");
`endif

endmodule
