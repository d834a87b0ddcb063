// =============================================================================
// cdm_chest_input.sv : cell classification, data delay, time interpolation
// =============================================================================

module cdm_chest_input
  import cdm_pkg::*;
  import cdm_chest_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_flush,
    input  logic                              i_cell_valid,
    input  cell_beat_t                        i_cell,
    input  cplx_t                             i_turned,
    input  logic         [COMMON_PHASE_W-1:0] i_bend_late,
    input  desc_t                             i_cell_desc,
    input  logic         [  PILOT_SEED_W-1:0] i_pilot_seed,
    input  logic         [         SET_W-1:0] i_interp_set,
    input  logic                              i_interp_force,
    input  logic         [         THR_W-1:0] i_interp_thr0,
    input  logic         [         THR_W-1:0] i_interp_thr1,
    input  logic         [         THR_W-1:0] i_interp_thr2,
    input  extent_t                           i_extent,
    output pos_rd_req_t                       o_pos_cp_req,
    input  pos_rd_data_t                      i_pos_cp_data,
    output pos_rd_req_t                       o_pos_tps_req,
    input  pos_rd_data_t                      i_pos_tps_data,
    input  logic                              i_phase_decided,
    input  logic                              i_phase_ok,
    input  logic                              i_phase_moved,
    input  logic         [               1:0] i_phase_prev,
    input  logic                              i_phase_busy,
    output logic                              o_restart,
    output logic                              o_energy_valid,
    output energy_t                           o_energy       [PILOT_PERIOD],
    output logic                              o_delay_push,
    output delay_entry_t                      o_delay_entry,
    output logic                              o_grid_valid,
    output grid_beat_t                        o_grid,
    output logic                              o_sym_push,
    output sym_info_t                         o_sym_info,
    output logic                              o_ir_req_valid,
    output ir_req_beat_t                      o_ir_req,
    output desc_t                             o_ir_req_desc,
    output logic                              o_est_valid
);

  localparam int unsigned SLOT_W = 2;
  localparam int unsigned MOD12_W = 4;
  localparam int unsigned CLASS_COUNT_W = 4;
  localparam int unsigned GAIN_HISTORY = 6;
  localparam int unsigned SCALED_W = 2 * SAMPLE_W;
  localparam int unsigned ROUNDED_W = SAMPLE_W + 2;

  // ---------------------------------------------------------------------------
  // Mode constants
  // ---------------------------------------------------------------------------
  function automatic logic [CP_IDX_W-1:0] cp_count(input mode_e mode);
    return (mode == MODE_8K) ? CP_IDX_W'(CP_COUNT_8K) : CP_IDX_W'(CP_COUNT_2K);
  endfunction

  function automatic logic [CP_IDX_W-1:0] tps_count(input mode_e mode);
    return (mode == MODE_8K) ? CP_IDX_W'(TPS_COUNT_8K) : CP_IDX_W'(TPS_COUNT_2K);
  endfunction

  function automatic logic [DELAY_ADDR_W-1:0] slot_base(input logic [SLOT_W-1:0] slot);
    return DELAY_ADDR_W'(slot * K_8K);
  endfunction

  function automatic logic [PILOT_SEED_W-1:0] prbs_step(input logic [PILOT_SEED_W-1:0] state);
    return {state[PILOT_SEED_W-2:0], state[PILOT_SEED_W-1] ^ state[PILOT_SEED_W-3]};
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient set and centre from the held extent
  // ---------------------------------------------------------------------------
  logic                 update;
  logic                 extent_valid;
  logic  [   SET_W-1:0] extent_set;
  logic  [CENTRE_W-1:0] extent_centre;
  logic  [   SET_W-1:0] set_nxt;
  logic  [         1:0] sym_count_r;
  mode_e                mode_r;

  assign update = i_cell_valid && i_cell.first && (sym_count_r == 2'd3);

  cdm_chest_extent u_extent (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_update     (update),
      .i_mode       (mode_r),
      .i_extent     (i_extent),
      .i_interp_thr0(i_interp_thr0),
      .i_interp_thr1(i_interp_thr1),
      .i_interp_thr2(i_interp_thr2),
      .o_valid      (extent_valid),
      .o_set        (extent_set),
      .o_centre     (extent_centre)
  );

  assign set_nxt = i_interp_force ? i_interp_set : extent_set;

  // ---------------------------------------------------------------------------
  // Symbol state
  // ---------------------------------------------------------------------------
  logic                      start;
  logic                      restart;
  logic  [       SLOT_W-1:0] slot_r;
  logic  [       SLOT_W-1:0] slot_nxt;
  logic                      out_exists_r;
  logic                      classify_r;
  logic                      classify_nxt;
  logic  [              1:0] phase_r;
  logic  [              1:0] phase_nxt;
  logic  [CLASS_COUNT_W-1:0] class_count_r;
  logic  [CLASS_COUNT_W-1:0] class_count_nxt;
  logic                      est_valid_r;
  logic                      est_valid_nxt;
  desc_t                     desc_hist_r     [DELAY_SLOTS];
  logic                      request_r;
  logic                      request_nxt;
  desc_t                     request_desc_r;
  desc_t                     out_desc;
  logic  [              1:0] out_phase;

  assign start        = i_cell_valid && i_cell.first;
  assign restart      = start && i_cell_desc.seq_break;
  assign slot_nxt     = (slot_r == SLOT_W'(DELAY_SLOTS - 1)) ? '0 : slot_r + 1'b1;
  assign classify_nxt = i_phase_decided && !restart;
  assign phase_nxt    = i_phase_prev + 2'd1;

  always_comb begin
    class_count_nxt = '0;
    if (classify_nxt && i_phase_ok && i_phase_moved) begin
      class_count_nxt = CLASS_COUNT_W'(1);
    end else if (classify_nxt && i_phase_ok) begin
      class_count_nxt = (class_count_r == CLASS_COUNT_W'(HISTORY_FULL)) ? class_count_r
                                                                 : class_count_r + 1'b1;
    end
  end

  assign est_valid_nxt = classify_nxt && i_phase_ok && (class_count_nxt == CLASS_COUNT_W'(HISTORY_FULL));

  // Every second symbol with a full history carries an impulse-response request
  assign request_nxt = est_valid_nxt && (sym_count_r == 2'd3) && !request_r;

  // Output symbol t = s - 3 is stamped from its own descriptor
  assign out_phase = classify_nxt ? phase_nxt + 2'd1 : desc_hist_r[DELAY_SLOTS-1].sym_idx[1:0];

  always_comb begin
    out_desc                = desc_hist_r[DELAY_SLOTS-1];
    out_desc.pilot_phase_ok = classify_nxt && i_phase_ok;
    out_desc.est_valid      = est_valid_nxt;
    if (classify_nxt) begin
      out_desc.sym_idx = SYM_IDX_W'(out_phase);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_r        <= SLOT_W'(DELAY_SLOTS - 1);
      sym_count_r   <= '0;
      out_exists_r  <= 1'b0;
      classify_r    <= 1'b0;
      phase_r       <= '0;
      class_count_r <= '0;
      est_valid_r   <= 1'b0;
      request_r     <= 1'b0;
      mode_r        <= MODE_2K;
      o_sym_push    <= 1'b0;
      o_restart     <= 1'b0;
    end else begin
      o_sym_push <= 1'b0;
      o_restart  <= restart;
      if (start) begin
        slot_r        <= slot_nxt;
        sym_count_r   <= (sym_count_r == 2'd3) ? sym_count_r : sym_count_r + 1'b1;
        out_exists_r  <= (sym_count_r == 2'd3);
        classify_r    <= classify_nxt;
        phase_r       <= phase_nxt;
        class_count_r <= class_count_nxt;
        est_valid_r   <= est_valid_nxt && (sym_count_r == 2'd3);
        request_r     <= request_nxt;
        mode_r        <= i_cell_desc.mode;
        o_sym_push    <= (sym_count_r == 2'd3);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      o_sym_info.desc               <= out_desc;
      o_sym_info.phase              <= out_phase;
      o_sym_info.set                <= set_nxt;
      o_sym_info.measured           <= extent_valid;
      o_sym_info.centre             <= extent_centre;
      o_sym_info.common             <= i_bend_late;
      desc_hist_r[0]                <= i_cell_desc;
      request_desc_r                <= i_cell_desc;
      request_desc_r.sym_idx        <= SYM_IDX_W'(phase_nxt);
      request_desc_r.pilot_phase_ok <= 1'b1;
      request_desc_r.est_valid      <= 1'b1;
      for (int index = 1; index < DELAY_SLOTS; index++) begin
        desc_hist_r[index] <= desc_hist_r[index-1];
      end
    end
  end

  assign o_est_valid = est_valid_r;

  // ---------------------------------------------------------------------------
  // Gain steps of symbols s - 6 to s
  // ---------------------------------------------------------------------------
  // Pilot A of symbol s - r and B of s - r - 4 are brought to the gain of
  // t = s - 3. A step at symbol s - j lies between A and t for r <= j <= 2
  // (factor 1/k) and between B and t for 3 <= j <= 3 + r (factor k). The
  // front end spaces its steps so that at most one of the seven is set.
  typedef struct packed {
    logic                    step;
    logic [GAIN_RATIO_W-1:0] ratio;
    logic [GAIN_RATIO_W-1:0] inverse;
  } gain_mark_t;

  localparam logic [GAIN_RATIO_W-1:0] UNITY = GAIN_RATIO_W'(2 ** GAIN_RATIO_FRAC_W);

  gain_mark_t                    gain_hist_r   [  GAIN_HISTORY];
  gain_mark_t                    gain_now      [GAIN_HISTORY+1];
  logic       [GAIN_RATIO_W-1:0] found_ratio;
  logic       [GAIN_RATIO_W-1:0] found_inverse;
  logic       [GAIN_RATIO_W-1:0] factor_a_r    [  PILOT_PERIOD];
  logic       [GAIN_RATIO_W-1:0] factor_b_r    [  PILOT_PERIOD];

  always_comb begin
    gain_now[0] = '{
        step: i_cell_desc.gain_step,
        ratio: i_cell_desc.gain_ratio,
        inverse: i_cell_desc.gain_inverse
    };
    for (int j = 1; j <= GAIN_HISTORY; j++) begin
      gain_now[j] = gain_hist_r[j-1];
    end
    found_ratio   = UNITY;
    found_inverse = UNITY;
    for (int j = GAIN_HISTORY; j >= 0; j--) begin
      if (gain_now[j].step) begin
        found_ratio   = gain_now[j].ratio;
        found_inverse = gain_now[j].inverse;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int j = 0; j < GAIN_HISTORY; j++) begin
        gain_hist_r[j] <= '{step: 1'b0, ratio: UNITY, inverse: UNITY};
      end
      for (int r = 0; r < PILOT_PERIOD; r++) begin
        factor_a_r[r] <= UNITY;
        factor_b_r[r] <= UNITY;
      end
    end else if (start) begin
      gain_hist_r[0] <= gain_now[0];
      for (int j = 1; j < GAIN_HISTORY; j++) begin
        gain_hist_r[j] <= gain_hist_r[j-1];
      end
      for (int r = 0; r < PILOT_PERIOD; r++) begin
        factor_a_r[r] <= UNITY;
        factor_b_r[r] <= UNITY;
        for (int j = r; j <= 2; j++) begin
          if (gain_now[j].step) begin
            factor_a_r[r] <= found_inverse;
          end
        end
        for (int j = 3; j <= 3 + r; j++) begin
          if (gain_now[j].step) begin
            factor_b_r[r] <= found_ratio;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: capture, carrier counters, reference sequence
  // ---------------------------------------------------------------------------
  logic                           valid0_r;
  cell_beat_t                     cell0_r;
  mode_e                          mode0_r;
  logic        [     MOD12_W-1:0] mod12_0_r;
  logic        [GRID_INDEX_W-1:0] grid0_r;
  logic        [     MOD12_W-1:0] mod12_next_r;
  logic        [GRID_INDEX_W-1:0] grid_next_r;
  logic        [PILOT_SEED_W-1:0] prbs_r;
  logic        [PILOT_SEED_W-1:0] prbs_now;
  pilot_cell_t                    pilot0_r;
  logic        [DELAY_ADDR_W-1:0] delay_addr0_r;
  logic        [    CP_IDX_W-1:0] cp_index_r;
  logic        [    CP_IDX_W-1:0] tps_index_r;
  logic        [    CP_IDX_W-1:0] cp_index0_r;
  logic        [    CP_IDX_W-1:0] tps_index0_r;
  logic        [     MOD12_W-1:0] mod12_in;
  logic        [GRID_INDEX_W-1:0] grid_in;

  assign prbs_now = i_cell.first ? i_pilot_seed : prbs_r;
  assign mod12_in = i_cell.first ? '0 : mod12_next_r;
  assign grid_in  = i_cell.first ? '0 : grid_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid0_r     <= 1'b0;
      mod12_next_r <= '0;
      grid_next_r  <= '0;
      prbs_r       <= '0;
    end else begin
      valid0_r <= i_cell_valid;
      if (i_cell_valid) begin
        prbs_r       <= prbs_step(prbs_now);
        mod12_next_r <= (mod12_in == MOD12_W'(PILOT_SPACING - 1)) ? '0 : mod12_in + 1'b1;
        grid_next_r  <= grid_ends(mod12_in) ? grid_in + 1'b1 : grid_in;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cell_valid) begin
      cell0_r <= i_cell;
      mode0_r <= i_cell.first ? i_cell_desc.mode : mode_r;
      mod12_0_r <= mod12_in;
      grid0_r <= grid_in;
      pilot0_r.re     <= prbs_now[PILOT_SEED_W-1] ? -(SAMPLE_W + 1)'(i_turned.re)
                                                  : (SAMPLE_W + 1)'(i_turned.re);
      pilot0_r.im     <= prbs_now[PILOT_SEED_W-1] ? -(SAMPLE_W + 1)'(i_turned.im)
                                                  : (SAMPLE_W + 1)'(i_turned.im);
      delay_addr0_r <= (i_cell.first ? slot_base(
          slot_nxt
      ) : slot_base(
          slot_r
      )) + DELAY_ADDR_W'(i_cell.carrier);
      cp_index0_r <= i_cell.first ? '0 : cp_index_r;
      tps_index0_r <= i_cell.first ? '0 : tps_index_r;
    end
  end

  // Position lists, data one clock after the request
  assign o_pos_cp_req.mode   = mode0_r;
  assign o_pos_cp_req.list   = LIST_CONTINUAL;
  assign o_pos_cp_req.index  = cp_index0_r;
  assign o_pos_tps_req.mode  = mode0_r;
  assign o_pos_tps_req.list  = LIST_TPS;
  assign o_pos_tps_req.index = tps_index0_r;

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  // The delay slot is read in stage 0 and written in stage 1, so every cell
  // leaves symbol s - 3 and takes its place. Both memories stay idle in reset
  // because the stage registers are unknown until the first reset clock.
  logic                          grid0;
  logic                          valid1_r;
  // verilator lint_off UNUSEDSIGNAL
  // The bend of a symbol comes from the turning stage.
  cell_beat_t                    cell1_r;
  // verilator lint_on UNUSEDSIGNAL
  logic       [DELAY_ADDR_W-1:0] delay_addr1_r;
  cplx_t                         delay_rdata;
  logic       [2*2*SAMPLE_W-1:0] history_rdata;
  logic                          history_we;
  logic       [GRID_INDEX_W-1:0] history_waddr;
  logic       [2*2*SAMPLE_W-1:0] history_wdata;

  assign grid0 = on_grid(mod12_0_r);

  cdm_ram_sp #(
      .DEPTH (DELAY_DEPTH),
      .WIDTH (2 * SAMPLE_W),
      .ADDR_W(DELAY_ADDR_W)
  ) u_delay_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (valid0_r || valid1_r)),
      .i_we   (valid1_r),
      .i_addr (valid1_r ? delay_addr1_r : delay_addr0_r),
      .i_wdata(cell1_r.data),
      .o_rdata(delay_rdata)
  );

  cdm_ram_sp #(
      .DEPTH (HISTORY_DEPTH),
      .WIDTH (2 * 2 * SAMPLE_W),
      .ADDR_W(GRID_INDEX_W)
  ) u_history_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && ((valid0_r && grid0) || history_we)),
      .i_we   (history_we),
      .i_addr (history_we ? history_waddr : grid0_r),
      .i_wdata(history_wdata),
      .o_rdata(history_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: classification
  // ---------------------------------------------------------------------------
  logic                           is_cp1;
  logic                           is_tps1;
  logic                           is_grid1;
  logic                           is_scattered1;
  logic        [     MOD12_W-1:0] mod12_1_r;
  logic        [GRID_INDEX_W-1:0] grid1_r;
  pilot_cell_t                    pilot1_r;
  mode_e                          mode1_r;
  logic        [    CP_IDX_W-1:0] cp_index1_r;
  logic        [    CP_IDX_W-1:0] tps_index1_r;

  assign is_cp1 = (cp_index1_r < cp_count(mode1_r)) && (i_pos_cp_data == cell1_r.carrier);
  assign is_tps1 = (tps_index1_r < tps_count(mode1_r)) && (i_pos_tps_data == cell1_r.carrier);
  assign is_grid1 = on_grid(mod12_1_r);
  assign is_scattered1 = classify_r && is_grid1 && (offset_of(mod12_1_r) == phase_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid1_r    <= 1'b0;
      cp_index_r  <= '0;
      tps_index_r <= '0;
    end else begin
      valid1_r <= valid0_r;
      if (valid1_r) begin
        cp_index_r  <= cp_index1_r + CP_IDX_W'(is_cp1);
        tps_index_r <= tps_index1_r + CP_IDX_W'(is_tps1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid0_r) begin
      cell1_r       <= cell0_r;
      delay_addr1_r <= delay_addr0_r;
      mod12_1_r     <= mod12_0_r;
      grid1_r       <= grid0_r;
      pilot1_r      <= pilot0_r;
      mode1_r       <= mode0_r;
      cp_index1_r   <= cp_index0_r;
      tps_index1_r  <= tps_index0_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: delay output, pilot value, power
  // ---------------------------------------------------------------------------
  logic                           valid2_r;
  logic                           last2_r;
  logic                           first2_r;
  logic                           grid2_r;
  logic                           scattered2_r;
  logic                           counted2_r;
  logic        [             1:0] offset2_r;
  logic        [   CARRIER_W-1:0] carrier2_r;
  logic        [GRID_INDEX_W-1:0] grid_index2_r;
  logic signed [    SAMPLE_W+1:0] triple_re2_r;
  logic signed [    SAMPLE_W+1:0] triple_im2_r;
  logic        [  2*SAMPLE_W-1:0] square_re2_r;
  logic        [  2*SAMPLE_W-1:0] square_im2_r;
  logic        [2*2*SAMPLE_W-1:0] history2_r;
  logic signed [    SAMPLE_W+1:0] cell_re1;
  logic signed [    SAMPLE_W+1:0] cell_im1;

  assign cell_re1 = (SAMPLE_W + 2)'(pilot1_r.re);
  assign cell_im1 = (SAMPLE_W + 2)'(pilot1_r.im);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid2_r     <= 1'b0;
      o_delay_push <= 1'b0;
    end else begin
      valid2_r     <= valid1_r;
      o_delay_push <= valid1_r && out_exists_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      o_delay_entry.y         <= delay_rdata;
      o_delay_entry.continual <= is_cp1;
      o_delay_entry.tps       <= is_tps1;
      first2_r                <= cell1_r.first;
      last2_r                 <= cell1_r.last;
      grid2_r                 <= is_grid1;
      scattered2_r            <= is_scattered1;
      counted2_r              <= is_grid1 && !is_cp1 && !is_tps1;
      offset2_r               <= offset_of(mod12_1_r);
      carrier2_r              <= cell1_r.carrier;
      grid_index2_r           <= grid1_r;
      triple_re2_r            <= cell_re1 + (cell_re1 <<< 1);
      triple_im2_r            <= cell_im1 + (cell_im1 <<< 1);
      square_re2_r            <= 32'($signed(cell1_r.data.re) * $signed(cell1_r.data.re));
      square_im2_r            <= 32'($signed(cell1_r.data.im) * $signed(cell1_r.data.im));
      history2_r              <= history_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: raw estimate Y * (+-3/4) and power sum
  // ---------------------------------------------------------------------------
  logic                           valid3_r;
  logic                           first3_r;
  logic                           last3_r;
  logic                           grid3_r;
  logic                           scattered3_r;
  logic                           counted3_r;
  logic        [             1:0] offset3_r;
  logic        [   CARRIER_W-1:0] carrier3_r;
  logic        [GRID_INDEX_W-1:0] grid_index3_r;
  cplx_t                          raw3_r;
  cplx_t                          latest3_r;
  cplx_t                          previous3_r;
  logic        [    2*SAMPLE_W:0] power3_r;
  // verilator lint_off UNUSEDSIGNAL
  // The rounded 3/4 of a signed cell fits 16 bits, so the top bits are copies.
  logic signed [    SAMPLE_W+1:0] raw_re;
  logic signed [    SAMPLE_W+1:0] raw_im;
  // verilator lint_on UNUSEDSIGNAL

  assign raw_re = (triple_re2_r + (SAMPLE_W + 2)'(2)) >>> 2;
  assign raw_im = (triple_im2_r + (SAMPLE_W + 2)'(2)) >>> 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      first3_r      <= first2_r;
      last3_r       <= last2_r;
      grid3_r       <= grid2_r;
      scattered3_r  <= scattered2_r;
      counted3_r    <= counted2_r;
      offset3_r     <= offset2_r;
      carrier3_r    <= carrier2_r;
      grid_index3_r <= grid_index2_r;
      raw3_r.re     <= SAMPLE_W'(raw_re);
      raw3_r.im     <= SAMPLE_W'(raw_im);
      latest3_r     <= history2_r[2*2*SAMPLE_W-1-:2*SAMPLE_W];
      previous3_r   <= history2_r[2*SAMPLE_W-1:0];
      power3_r      <= (2 * SAMPLE_W + 1)'(square_re2_r) + (2 * SAMPLE_W + 1)'(square_im2_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: history update, interpolation terms, power accumulation
  // ---------------------------------------------------------------------------
  // Latest pilot A at symbol s - r and previous B at s - r - 4, with
  // r = (phase - offset) mod 4. Output t = s - 3 takes (d A + (4 - d) B) / 4
  // with d = r + 1, kept with two fraction bits.
  cplx_t                      latest_new;
  cplx_t                      previous_new;
  logic    [             1:0] distance;
  logic                       valid4_r;
  logic                       grid4_r;
  logic    [   CARRIER_W-1:0] carrier4_r;
  logic    [GRID_INDEX_W-1:0] grid_index4_r;
  grid_t                      term_a4_r;
  grid_t                      term_b4_r;
  energy_t                    energy_r      [PILOT_PERIOD];
  logic    [    ENERGY_W-1:0] power_scaled;

  assign latest_new    = scattered3_r ? raw3_r : latest3_r;
  assign previous_new  = scattered3_r ? latest3_r : previous3_r;
  assign distance      = phase_r - offset3_r;

  assign history_we    = valid3_r && scattered3_r;
  assign history_waddr = grid_index3_r;
  assign history_wdata = {latest_new, previous_new};

  function automatic logic signed [GRID_W-1:0] times(input logic signed [SAMPLE_W-1:0] value,
                                                     input logic [2:0] weight);
    logic signed [GRID_W-1:0] wide;
    wide = GRID_W'(value);
    case (weight)
      3'd1:    return wide;
      3'd2:    return wide <<< 1;
      3'd3:    return wide + (wide <<< 1);
      3'd4:    return wide <<< 2;
      default: return '0;
    endcase
  endfunction

  // Gain scaling: product, rounding and saturation one stage each
  logic                           valid_s1_r;
  logic                           valid_s2_r;
  logic                           valid_s3_r;
  logic                           grid_s_r      [3];
  logic        [   CARRIER_W-1:0] carrier_s_r   [3];
  logic        [GRID_INDEX_W-1:0] grid_index_s_r[3];
  logic        [             1:0] distance_s_r  [3];
  logic signed [    SCALED_W-1:0] scaled_s1_r   [4];
  logic signed [   ROUNDED_W-1:0] rounded_s2_r  [4];
  cplx_t                          latest_s3_r;
  cplx_t                          previous_s3_r;
  logic signed [    SAMPLE_W-1:0] factor_a;
  logic signed [    SAMPLE_W-1:0] factor_b;

  assign factor_a = $signed(factor_a_r[distance]);
  assign factor_b = $signed(factor_b_r[distance]);

  function automatic sample_t limit_sample(input logic signed [ROUNDED_W-1:0] value);
    if (value > ROUNDED_W'(2 ** (SAMPLE_W - 1) - 1)) begin
      return sample_t'(2 ** (SAMPLE_W - 1) - 1);
    end else if (value < -ROUNDED_W'(2 ** (SAMPLE_W - 1))) begin
      return sample_t'(-(2 ** (SAMPLE_W - 1)));
    end
    return sample_t'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_s1_r <= 1'b0;
      valid_s2_r <= 1'b0;
      valid_s3_r <= 1'b0;
      valid4_r   <= 1'b0;
    end else begin
      valid_s1_r <= valid3_r;
      valid_s2_r <= valid_s1_r;
      valid_s3_r <= valid_s2_r;
      valid4_r   <= valid_s3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      grid_s_r[0]       <= grid3_r;
      carrier_s_r[0]    <= carrier3_r;
      grid_index_s_r[0] <= grid_index3_r;
      distance_s_r[0]   <= distance;
      scaled_s1_r[0]    <= latest_new.re * factor_a;
      scaled_s1_r[1]    <= latest_new.im * factor_a;
      scaled_s1_r[2]    <= previous_new.re * factor_b;
      scaled_s1_r[3]    <= previous_new.im * factor_b;
    end
    if (valid_s1_r) begin
      grid_s_r[1]       <= grid_s_r[0];
      carrier_s_r[1]    <= carrier_s_r[0];
      grid_index_s_r[1] <= grid_index_s_r[0];
      distance_s_r[1]   <= distance_s_r[0];
      for (int part = 0; part < 4; part++) begin
        rounded_s2_r[part] <= ROUNDED_W'((scaled_s1_r[part]
            + SCALED_W'(2 ** (GAIN_RATIO_FRAC_W - 1))) >>> GAIN_RATIO_FRAC_W);
      end
    end
    if (valid_s2_r) begin
      grid_s_r[2]       <= grid_s_r[1];
      carrier_s_r[2]    <= carrier_s_r[1];
      grid_index_s_r[2] <= grid_index_s_r[1];
      distance_s_r[2]   <= distance_s_r[1];
      latest_s3_r.re    <= limit_sample(rounded_s2_r[0]);
      latest_s3_r.im    <= limit_sample(rounded_s2_r[1]);
      previous_s3_r.re  <= limit_sample(rounded_s2_r[2]);
      previous_s3_r.im  <= limit_sample(rounded_s2_r[3]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_s3_r) begin
      grid4_r       <= grid_s_r[2];
      carrier4_r    <= carrier_s_r[2];
      grid_index4_r <= grid_index_s_r[2];
      term_a4_r.re  <= times(latest_s3_r.re, 3'(distance_s_r[2]) + 3'd1);
      term_a4_r.im  <= times(latest_s3_r.im, 3'(distance_s_r[2]) + 3'd1);
      term_b4_r.re  <= times(previous_s3_r.re, 3'd3 - 3'(distance_s_r[2]));
      term_b4_r.im  <= times(previous_s3_r.im, 3'd3 - 3'(distance_s_r[2]));
    end
  end

  // Continual pilots and TPS cells are left out of the phase power
  assign power_scaled = ENERGY_W'(power3_r >> ENERGY_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_energy_valid <= 1'b0;
      for (int offset = 0; offset < PILOT_PERIOD; offset++) begin
        energy_r[offset] <= '0;
      end
    end else begin
      o_energy_valid <= valid3_r && last3_r;
      if (valid3_r) begin
        for (int offset = 0; offset < PILOT_PERIOD; offset++) begin
          energy_r[offset] <= (first3_r ? '0 : energy_r[offset])
              + ((counted3_r && offset3_r == 2'(offset)) ? power_scaled : '0);
        end
      end
    end
  end

  assign o_energy = energy_r;

  // ---------------------------------------------------------------------------
  // Stage 5: grid value out
  // ---------------------------------------------------------------------------
  // Grid values of a symbol without a full history go out as zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_grid_valid <= 1'b0;
    end else begin
      o_grid_valid <= valid4_r && grid4_r && out_exists_r;
    end
  end

  logic [GRID_INDEX_W-1:0] grid_index5_r;

  always_ff @(posedge i_clk) begin
    if (valid4_r) begin
      o_grid.carrier  <= carrier4_r;
      o_grid.value.re <= est_valid_r ? term_a4_r.re + term_b4_r.re : '0;
      o_grid.value.im <= est_valid_r ? term_a4_r.im + term_b4_r.im : '0;
      grid_index5_r   <= grid_index4_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: impulse-response request
  // ---------------------------------------------------------------------------
  // The grid value is rounded to an integer and saturated to +-32767, so the
  // FFT can conjugate it. Address a holds grid value a.
  logic [GRID_INDEX_W-1:0] grid_last;

  function automatic sample_t round_grid(input logic signed [GRID_W-1:0] value);
    if (value > GRID_W'(4 * (2 ** (SAMPLE_W - 1) - 1))) begin
      return sample_t'(2 ** (SAMPLE_W - 1) - 1);
    end else if (value < -GRID_W'(4 * (2 ** (SAMPLE_W - 1) - 1) + 2)) begin
      return -sample_t'(2 ** (SAMPLE_W - 1) - 1);
    end
    return sample_t'((value + GRID_W'(2)) >>> H_FRAC_W);
  endfunction

  assign grid_last = (mode_r == MODE_8K) ? GRID_INDEX_W'(GRID_LAST_8K) : GRID_INDEX_W'(GRID_LAST_2K);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_ir_req_valid <= 1'b0;
    end else begin
      o_ir_req_valid <= o_grid_valid && request_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_grid_valid) begin
      o_ir_req.first   <= (grid_index5_r == '0);
      o_ir_req.last    <= (grid_index5_r == grid_last);
      o_ir_req.addr    <= IR_ADDR_W'(grid_index5_r);
      o_ir_req.data.re <= round_grid(o_grid.value.re);
      o_ir_req.data.im <= round_grid(o_grid.value.im);
    end
  end

  assign o_ir_req_desc = request_desc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [CARRIER_W-1:0] expected_carrier_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      expected_carrier_r <= '0;
    end else if (i_cell_valid) begin
      expected_carrier_r <= i_cell.last ? '0 : i_cell.carrier + 1'b1;
    end
  end

  property p_carrier_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_cell_valid |-> (i_cell.first ? (i_cell.carrier == '0) : (i_cell.carrier == expected_carrier_r));
  endproperty
  a_carrier_order :
  assert property (p_carrier_order)
  else $error("cdm_chest_input: carriers not in ascending order from zero");

  property p_last_carrier;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_cell_valid && i_cell.last |->
        i_cell.carrier == ((mode_r == MODE_8K) ? CARRIER_W'(K_8K - 1) : CARRIER_W'(K_2K - 1));
  endproperty
  a_last_carrier :
  assert property (p_last_carrier)
  else $error("cdm_chest_input: symbol ends on a carrier other than K - 1");

  property p_phase_ready;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) start |-> !i_phase_busy;
  endproperty
  a_phase_ready :
  assert property (p_phase_ready)
  else $error("cdm_chest_input: symbol started before the pilot phase decision of the last one");

  property p_history_port;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) !(valid0_r && grid0 && history_we);
  endproperty
  a_history_port :
  assert property (p_history_port)
  else $error("cdm_chest_input: pilot history read and write in one clock");
`endif

endmodule
