// =============================================================================
// cdm_ctrl_regs.sv : register file, field checks and read mux
// =============================================================================

module cdm_ctrl_regs
  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // lookup in the APB setup cycle
    input  logic [REG_OFFSET_W-1:0] i_look_offset,
    input  logic                    i_look_write,
    input  logic [  APB_DATA_W-1:0] i_look_wdata,
    input  logic [  APB_STRB_W-1:0] i_look_strb,
    output logic [  APB_DATA_W-1:0] o_look_rdata,
    output logic                    o_look_error,

    // write in the APB completing cycle
    input logic                    i_wr,
    input logic [REG_OFFSET_W-1:0] i_wr_offset,
    input logic [  APB_DATA_W-1:0] i_wr_data,
    input logic [  APB_STRB_W-1:0] i_wr_strb,

    // fields
    output cfg_t                     o_cfg,
    output logic [TICK_CLOCKS_W-1:0] o_tick_clocks,
    output logic [    TIMEOUT_W-1:0] o_timeout       [TIMEOUT_STEPS],
    output logic                     o_soft_reset_nxt,
    output logic                     o_acq_enable_nxt,
    output logic                     o_retune,
    output logic                     o_carrier_arm,
    output logic                     o_capture_start,

    // interrupt registers
    output logic [IRQ_W-1:0] o_irq_clear,
    output logic             o_irq_enable_we,
    output logic [IRQ_W-1:0] o_irq_enable_wdata,
    input  logic [IRQ_W-1:0] i_irq_raw,
    input  logic [IRQ_W-1:0] i_irq_enable,

    // lock state
    input lock_state_e               i_lock_state,
    input logic                      i_lock,
    input logic        [COUNT_W-1:0] i_restart_count,

    // unit status
    input fe_status_t    i_fe_status,
    input acq_status_t   i_acq_status,
    input fft_status_t   i_fft_status,
    input chest_status_t i_chest_status,
    input sdm_status_t   i_sdm_status,
    input vit_status_t   i_vit_status,
    input outer_status_t i_outer_status,
    input tps_status_t   i_tps_status,
    input trk_status_t   i_trk_status,
    input meas_status_t  i_meas_status,
    input stat_counts_t  i_stat_counts
);

  // ---------------------------------------------------------------------------
  // Configuration words
  // ---------------------------------------------------------------------------
  localparam logic [31:0] WORD_MASK[CFG_WORDS] = '{
      32'h0107_3331,
      32'h0F0F_0FFF,
      32'h0F01_00FF,
      32'h0000_0FFF,
      32'h0000_0FFF,
      32'h0F0F_FFFF,
      32'h0000_00FF,
      32'h0F13_07FF,
      32'h0000_0F1F,
      32'h0000_7FFF,
      32'h0000_FFFF,
      32'h000F_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_0071,
      32'h007F_0F0F,
      32'hFF0F_FF0F,
      32'h00FF_FFFF,
      32'hFF0F_FF0F,
      32'h00FF_FFFF,
      32'hFF0F_FF0F,
      32'h00FF_FFFF,
      32'h0000_FFFF,
      32'h1FFF_1FFF,
      32'h0000_1FFF,
      32'h0001_0F0F,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h1FFF_FF03,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0FFF
  };

  // 2K, guard 1/4, 8 MHz, QPSK, rate 1/2, AGC at -12 dBFS, timeouts of 200.
  // TO_SYNC resets to 256 so that need_frame can wait for frame_confirm + 1
  // TPS frames at the reset frame_confirm.
  // The seeds reset to 0, which no write may set, until firmware loads them.
  localparam logic [31:0] WORD_RESET[CFG_WORDS] = '{
      32'h0000_0030,
      32'h040A_00E0,
      32'h0C00_0010,
      32'h0000_0800,
      32'h0000_0157,
      32'h0202_14C0,
      32'h0000_0020,
      32'h0400_0000,
      32'h0000_0314,
      32'h0000_0000,
      32'h0000_0000,
      32'(TICK_RESET),
      32'(TIMEOUT_RESET),
      32'(TIMEOUT_RESET),
      32'(TIMEOUT_RESET),
      32'(TIMEOUT_RESET),
      32'(TIMEOUT_RESET),
      32'(SYNC_TIMEOUT_RESET),
      32'h0000_0070,
      32'h0017_0202,
      32'hA604_5202,
      32'h0018_0400,
      32'hF403_F202,
      32'h0008_0200,
      32'hFF02_FF01,
      32'h0008_0010,
      32'h0000_8410,
      32'h0040_0020,
      32'h0000_0100,
      32'h0001_0402,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0100,
      32'h0000_0044,
      32'h8000_0000,
      32'h8000_0000,
      32'h8000_0000,
      32'h8000_0000,
      32'h0000_0380
  };

  logic [31:0] word_r[CFG_WORDS];

  function automatic logic word_index(input logic [REG_OFFSET_W-1:0] offset,
                                      output cfg_word_e index);
    word_index = 1'b1;
    index      = W_TX_CFG;
    unique case (offset)
      OFS_TX_CFG:      index = W_TX_CFG;
      OFS_AGC_CFG:     index = W_AGC_CFG;
      OFS_AGC_LOCK:    index = W_AGC_LOCK;
      OFS_AGC_INIT:    index = W_AGC_INIT;
      OFS_BB_CFG:      index = W_BB_CFG;
      OFS_ACQ_CFG:     index = W_ACQ_CFG;
      OFS_INT_CFG:     index = W_INT_CFG;
      OFS_CHEST_CFG:   index = W_CHEST_CFG;
      OFS_OUTER_CFG:   index = W_OUTER_CFG;
      OFS_ED_SEED:     index = W_ED_SEED;
      OFS_TPS_SYNC:    index = W_TPS_SYNC;
      OFS_TICK_CLOCKS: index = W_TICK_CLOCKS;
      OFS_TO_AGC:      index = W_TO_AGC;
      OFS_TO_CP:       index = W_TO_CP;
      OFS_TO_INT:      index = W_TO_INT;
      OFS_TO_LOOP:     index = W_TO_LOOP;
      OFS_TO_FILL:     index = W_TO_FILL;
      OFS_TO_SYNC:     index = W_TO_SYNC;
      OFS_LOCK_CFG:    index = W_LOCK_CFG;
      OFS_TPS_CFG:     index = W_TPS_CFG;
      OFS_CAR_GAIN:    index = W_CAR_GAIN;
      OFS_CAR_LOCK:    index = W_CAR_LOCK;
      OFS_SAM_GAIN:    index = W_SAM_GAIN;
      OFS_SAM_LOCK:    index = W_SAM_LOCK;
      OFS_TIM_GAIN:    index = W_TIM_GAIN;
      OFS_TIM_LOCK:    index = W_TIM_LOCK;
      OFS_TIM_CFG:     index = W_TIM_CFG;
      OFS_INTERP_THR0: index = W_INTERP_THR0;
      OFS_INTERP_THR1: index = W_INTERP_THR1;
      OFS_MER_CFG:     index = W_MER_CFG;
      OFS_MER_CORR0:   index = W_MER_CORR0;
      OFS_MER_CORR1:   index = W_MER_CORR1;
      OFS_CAPTURE_CFG: index = W_CAPTURE_CFG;
      OFS_STAT_CFG:    index = W_STAT_CFG;
      OFS_EST_NOISE0:  index = W_EST_NOISE0;
      OFS_EST_NOISE1:  index = W_EST_NOISE1;
      OFS_EST_NOISE2:  index = W_EST_NOISE2;
      OFS_EST_NOISE3:  index = W_EST_NOISE3;
      OFS_OUTER_SYNC:  index = W_OUTER_SYNC;
      default:         word_index = 1'b0;
    endcase
  endfunction

  // Illegal values answer PSLVERR. A seed or the TPS sync word is checked only
  // when a strobe of its lanes is high, because it resets to 0 and another
  // field may be written first.
  function automatic logic word_legal(input cfg_word_e index, input logic [27:0] word,
                                      input logic [1:0] strb);
    word_legal = 1'b1;
    unique case (index)
      W_TX_CFG: word_legal = (word[13:12] != 2'd3) && (word[18:16] <= 3'd4);
      W_CHEST_CFG: word_legal = ((word[10:0] != '0) || (strb[1:0] == '0)) && (word[27:24] != '0);
      W_OUTER_SYNC: word_legal = (word[11:8] != '0) && (word[7:0] != '0);
      W_ED_SEED: word_legal = (word[14:0] != '0) || (strb[1:0] == '0);
      W_TPS_SYNC: word_legal = (word[15:0] != '0) || (strb[1:0] == '0);
      W_ACQ_CFG: word_legal = (word[7:0] >= EDGE_FRAC_MIN);
      W_TICK_CLOCKS: word_legal = (word[19:0] != '0);
      W_TO_AGC, W_TO_CP, W_TO_INT, W_TO_LOOP, W_TO_FILL, W_TO_SYNC, W_STAT_CFG: begin
        word_legal = (word[15:0] != '0);
      end
      W_TPS_CFG: begin
        word_legal = (word[3:0] != '0) && (word[11:8] != '0) && (word[22:16] != '0) &&
            (word[22:16] <= 7'd66);
      end
      W_CAR_LOCK, W_SAM_LOCK, W_TIM_LOCK: word_legal = (word[23:16] != '0);
      W_TIM_GAIN: word_legal = (word[3:0] != '0) && (word[19:16] != '0);
      W_TIM_CFG: word_legal = (word[11:8] != '0);
      W_MER_CFG: word_legal = (word[11:8] <= 4'd10) && (word[3:0] <= 4'd8);
      W_CAPTURE_CFG: word_legal = (word[15:8] != '0) && (word[1:0] != 2'd3);
      default: word_legal = 1'b1;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [APB_STRB_W-1:0] strb);
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      strobe_mask[8*lane+:8] = {8{strb[lane]}};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Control register
  // ---------------------------------------------------------------------------
  logic soft_reset_r;
  logic soft_reset_nxt;
  logic acq_enable_r;
  logic acq_enable_nxt;
  logic ctrl_wr;

  assign ctrl_wr = i_wr && (i_wr_offset == OFS_CTRL) && i_wr_strb[0];

  always_comb begin
    soft_reset_nxt = soft_reset_r;
    acq_enable_nxt = acq_enable_r;
    if (ctrl_wr) begin
      soft_reset_nxt = i_wr_data[0];
      acq_enable_nxt = i_wr_data[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_reset_r <= 1'b0;
      acq_enable_r <= 1'b0;
    end else begin
      soft_reset_r <= soft_reset_nxt;
      acq_enable_r <= acq_enable_nxt;
    end
  end

  assign o_soft_reset_nxt = soft_reset_nxt;
  assign o_acq_enable_nxt = acq_enable_nxt;
  assign o_retune = ctrl_wr && i_wr_data[1];

  // ---------------------------------------------------------------------------
  // Measurement commands
  // ---------------------------------------------------------------------------
  logic meas_wr;
  logic carrier_arm_r;
  logic capture_start_r;

  assign meas_wr = i_wr && (i_wr_offset == OFS_MEAS_CMD) && i_wr_strb[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carrier_arm_r   <= 1'b0;
      capture_start_r <= 1'b0;
    end else begin
      carrier_arm_r   <= meas_wr && i_wr_data[0];
      capture_start_r <= meas_wr && i_wr_data[1];
    end
  end

  assign o_carrier_arm = carrier_arm_r;
  assign o_capture_start = capture_start_r;

  // ---------------------------------------------------------------------------
  // Interrupt register writes
  // ---------------------------------------------------------------------------
  assign o_irq_clear = (i_wr && (i_wr_offset == OFS_IRQ_STATUS) && i_wr_strb[0]) ?
      i_wr_data[IRQ_W-1:0] : '0;
  assign o_irq_enable_we = i_wr && (i_wr_offset == OFS_IRQ_ENABLE) && i_wr_strb[0];
  assign o_irq_enable_wdata = i_wr_data[IRQ_W-1:0];

  // ---------------------------------------------------------------------------
  // Doppler class registers
  // ---------------------------------------------------------------------------
  localparam logic [31:0] DET_MASK = 32'h0000_0F0F;
  localparam logic [31:0] DET_RESET = 32'h0000_0004;
  localparam logic [31:0] DOPPLER_CFG_MASK = 32'h0000_000F;
  localparam logic [31:0] DOPPLER_CFG_RESET = 32'h0000_0008;
  localparam logic [3:0] WINDOW_MIN = 4'd4;
  localparam logic [3:0] WINDOW_MAX = 4'd8;

  logic [31:0] car_det_r;
  logic [31:0] sam_det_r;
  logic [31:0] doppler_cfg_r;
  logic [31:0] doppler_look;
  logic        doppler_look_hit;
  logic        doppler_look_legal;
  logic [ 3:0] doppler_look_window;

  function automatic logic window_legal(input logic [3:0] window_log2);
    return (window_log2 >= WINDOW_MIN) && (window_log2 <= WINDOW_MAX);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_det_r     <= DET_RESET;
      sam_det_r     <= DET_RESET;
      doppler_cfg_r <= DOPPLER_CFG_RESET;
    end else if (i_wr) begin
      unique case (i_wr_offset)
        OFS_CAR_DET: begin
          car_det_r <= ((car_det_r & ~strobe_mask(i_wr_strb)) |
                        (i_wr_data & strobe_mask(i_wr_strb))) & DET_MASK;
        end
        OFS_SAM_DET: begin
          sam_det_r <= ((sam_det_r & ~strobe_mask(i_wr_strb)) |
                        (i_wr_data & strobe_mask(i_wr_strb))) & DET_MASK;
        end
        OFS_DOPPLER_CFG: begin
          doppler_cfg_r <= ((doppler_cfg_r & ~strobe_mask(i_wr_strb)) |
                            (i_wr_data & strobe_mask(i_wr_strb))) & DOPPLER_CFG_MASK;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    doppler_look_hit = 1'b1;
    doppler_look     = '0;
    unique case (i_look_offset)
      OFS_CAR_DET:     doppler_look = car_det_r;
      OFS_SAM_DET:     doppler_look = sam_det_r;
      OFS_DOPPLER_CFG: doppler_look = doppler_cfg_r;
      OFS_DOPPLER: begin
        doppler_look[31]            = i_trk_status.doppler_valid;
        doppler_look[DOPPLER_W-1:0] = i_trk_status.doppler_spread;
      end
      default:         doppler_look_hit = 1'b0;
    endcase
    // window_log2 sits in lane 0
    doppler_look_window = i_look_strb[0] ? i_look_wdata[3:0] : doppler_look[3:0];
    doppler_look_legal = !i_look_write || !((i_look_offset == OFS_CAR_DET) ||
                                             (i_look_offset == OFS_SAM_DET)) ||
                         window_legal(doppler_look_window);
  end

  // ---------------------------------------------------------------------------
  // Configuration word writes
  // ---------------------------------------------------------------------------
  cfg_word_e        wr_index;
  logic             wr_hit;

  logic      [31:0] wr_merged;

  always_comb begin
    wr_hit = word_index(i_wr_offset, wr_index);
    wr_merged = ((word_r[wr_index] & ~strobe_mask(i_wr_strb)) |
                 (i_wr_data & strobe_mask(i_wr_strb))) & WORD_MASK[wr_index];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < CFG_WORDS; word++) begin
        word_r[word] <= WORD_RESET[word];
      end
    end else if (i_wr && wr_hit) begin
      word_r[wr_index] <= wr_merged;
    end
  end

  // ---------------------------------------------------------------------------
  // Profile read-range anchor
  // ---------------------------------------------------------------------------
  localparam logic [7:0] ANCHOR_FORGET_RESET = 8'h40;
  localparam logic [3:0] READ_LOG2_RESET = 4'h5;
  localparam logic [3:0] READ_LOG2_MAX = 4'h8;
  localparam logic [7:0] READ_MARGIN_RESET = 8'h10;

  logic [7:0] tim_anchor_r;
  logic [3:0] read_log2_r;
  logic [7:0] read_margin_r;
  logic       tim_anchor_hit;

  assign tim_anchor_hit = i_wr && (i_wr_offset == OFS_TIM_ANCHOR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tim_anchor_r  <= ANCHOR_FORGET_RESET;
      read_log2_r   <= READ_LOG2_RESET;
      read_margin_r <= READ_MARGIN_RESET;
    end else if (tim_anchor_hit) begin
      if (i_wr_strb[0]) begin
        tim_anchor_r <= i_wr_data[7:0];
      end
      if (i_wr_strb[1]) begin
        read_log2_r <= i_wr_data[11:8];
      end
      if (i_wr_strb[2]) begin
        read_margin_r <= i_wr_data[23:16];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Field outputs
  // ---------------------------------------------------------------------------
  function automatic loop_cfg_t loop_fields(input cfg_word_e gain, input cfg_word_e lock);
    loop_fields = '{
        acq_kp: word_r[gain][3:0],
        acq_ki: word_r[gain][11:8],
        acq_kr: word_r[gain][15:12],
        trk_kp: word_r[gain][19:16],
        trk_ki: word_r[gain][27:24],
        trk_kr: word_r[gain][31:28],
        lock_thr: word_r[lock][15:0],
        lock_count: word_r[lock][23:16]
    };
  endfunction

  always_comb begin
    o_cfg.mode                  = mode_e'(word_r[W_TX_CFG][0]);
    o_cfg.guard                 = guard_e'(word_r[W_TX_CFG][5:4]);
    o_cfg.bandwidth             = bandwidth_e'(word_r[W_TX_CFG][9:8]);
    o_cfg.constellation         = const_e'(word_r[W_TX_CFG][13:12]);
    o_cfg.rate                  = rate_e'(word_r[W_TX_CFG][18:16]);
    o_cfg.auto_mode             = word_r[W_TX_CFG][24];
    o_cfg.agc_target            = word_r[W_AGC_CFG][11:0];
    o_cfg.agc_window_log2       = word_r[W_AGC_CFG][19:16];
    o_cfg.agc_gain_shift        = word_r[W_AGC_CFG][27:24];
    o_cfg.agc_lock_band         = word_r[W_AGC_LOCK][7:0];
    o_cfg.agc_hold              = word_r[W_AGC_LOCK][16];
    o_cfg.dc_shift              = word_r[W_AGC_LOCK][27:24];
    o_cfg.agc_gain_init         = word_r[W_AGC_INIT][AGC_GAIN_W-1:0];
    o_cfg.bb_target             = word_r[W_BB_CFG][11:0];
    o_cfg.acq_edge_frac         = word_r[W_ACQ_CFG][7:0];
    o_cfg.acq_margin            = word_r[W_ACQ_CFG][15:8];
    o_cfg.acq_confirm           = word_r[W_ACQ_CFG][19:16];
    o_cfg.acq_avg_log2          = word_r[W_ACQ_CFG][27:24];
    o_cfg.int_ratio             = word_r[W_INT_CFG][7:0];
    o_cfg.pilot_seed            = word_r[W_CHEST_CFG][PILOT_SEED_W-1:0];
    o_cfg.interp_set            = word_r[W_CHEST_CFG][17:16];
    o_cfg.ber_window_log2       = word_r[W_OUTER_CFG][4:0];
    o_cfg.sync_confirm          = word_r[W_OUTER_CFG][11:8];
    o_cfg.sync_other            = word_r[W_OUTER_SYNC][11:8];
    o_cfg.sync_hold             = word_r[W_OUTER_SYNC][7:0];
    o_cfg.phase_run             = word_r[W_CHEST_CFG][27:24];
    o_cfg.ed_seed               = word_r[W_ED_SEED][ED_SEED_W-1:0];
    o_cfg.tps_sync_word         = word_r[W_TPS_SYNC][TPS_SYNC_W-1:0];
    o_cfg.interp_force          = word_r[W_CHEST_CFG][20];
    o_cfg.interp_thr0           = word_r[W_INTERP_THR0][CARRIER_W-1:0];
    o_cfg.interp_thr1           = word_r[W_INTERP_THR0][16+:CARRIER_W];
    o_cfg.interp_thr2           = word_r[W_INTERP_THR1][CARRIER_W-1:0];
    o_cfg.need_frame            = word_r[W_LOCK_CFG][0];
    o_cfg.loop_wait             = word_r[W_LOCK_CFG][6:4];
    o_cfg.tps_confirm           = word_r[W_TPS_CFG][3:0];
    o_cfg.tps_miss              = word_r[W_TPS_CFG][11:8];
    o_cfg.tps_frame_num_pos     = word_r[W_TPS_CFG][16+:SYM_IDX_W];
    o_cfg.car_cfg               = loop_fields(W_CAR_GAIN, W_CAR_LOCK);
    o_cfg.sam_cfg               = loop_fields(W_SAM_GAIN, W_SAM_LOCK);
    o_cfg.tim_cfg               = loop_fields(W_TIM_GAIN, W_TIM_LOCK);
    o_cfg.tim_level             = word_r[W_TIM_CFG][7:0];
    o_cfg.tim_max_step          = word_r[W_TIM_CFG][11:8];
    o_cfg.tim_hold              = word_r[W_TIM_CFG][15:12];
    o_cfg.tim_forget            = tim_anchor_r;
    o_cfg.tim_read_log2         = read_log2_r;
    o_cfg.tim_read_margin       = read_margin_r;
    o_cfg.mer_avg_log2          = word_r[W_MER_CFG][3:0];
    o_cfg.mer_decision_corr     = word_r[W_MER_CFG][16];
    o_cfg.mer_carrier_log2      = word_r[W_MER_CFG][11:8];
    o_cfg.mer_corr_qpsk         = word_r[W_MER_CORR0][15:0];
    o_cfg.mer_corr_16qam        = word_r[W_MER_CORR0][31:16];
    o_cfg.mer_corr_64qam        = word_r[W_MER_CORR1][15:0];
    o_cfg.est_noise_db[0]       = word_r[W_EST_NOISE0][15:0];
    o_cfg.est_noise_db[1]       = word_r[W_EST_NOISE1][15:0];
    o_cfg.est_noise_db[2]       = word_r[W_EST_NOISE2][15:0];
    o_cfg.est_noise_db[3]       = word_r[W_EST_NOISE3][15:0];
    o_cfg.est_noise_scale[0]    = word_r[W_EST_NOISE0][31:16];
    o_cfg.est_noise_scale[1]    = word_r[W_EST_NOISE1][31:16];
    o_cfg.est_noise_scale[2]    = word_r[W_EST_NOISE2][31:16];
    o_cfg.est_noise_scale[3]    = word_r[W_EST_NOISE3][31:16];
    o_cfg.capture_kind          = word_r[W_CAPTURE_CFG][1:0];
    o_cfg.capture_stride        = word_r[W_CAPTURE_CFG][15:8];
    o_cfg.capture_start_carrier = word_r[W_CAPTURE_CFG][16+:CARRIER_W];
    o_cfg.stat_symbols          = word_r[W_STAT_CFG][15:0];
    o_cfg.car_det               = '{acc_log2: car_det_r[11:8], window_log2: car_det_r[3:0]};
    o_cfg.sam_det               = '{acc_log2: sam_det_r[11:8], window_log2: sam_det_r[3:0]};
    o_cfg.doppler_avg_log2      = doppler_cfg_r[3:0];
  end

  assign o_tick_clocks = word_r[W_TICK_CLOCKS][TICK_CLOCKS_W-1:0];

  always_comb begin
    for (int step = 0; step < TIMEOUT_STEPS; step++) begin
      o_timeout[step] = word_r[int'(W_TO_AGC)+step][TIMEOUT_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup: read data and write check
  // ---------------------------------------------------------------------------
  cfg_word_e        look_index;
  logic             look_hit;
  logic      [27:0] look_merged;

  always_comb begin
    look_hit = word_index(i_look_offset, look_index);
    look_merged = 28'(((word_r[look_index] & ~strobe_mask(i_look_strb)) |
                       (i_look_wdata & strobe_mask(i_look_strb))) & WORD_MASK[look_index]);
    o_look_rdata = '0;
    o_look_error = 1'b0;

    if (look_hit) begin
      o_look_rdata = word_r[look_index];
      o_look_error = i_look_write && !word_legal(look_index, look_merged, i_look_strb[1:0]);
    end else if (doppler_look_hit) begin
      o_look_rdata = doppler_look;
      o_look_error = !doppler_look_legal;
    end else begin
      unique case (i_look_offset)
        OFS_ID:                 o_look_rdata = ID_VALUE;
        OFS_CTRL:               o_look_rdata = {29'b0, acq_enable_r, 1'b0, soft_reset_r};
        OFS_LOCK_STATE:         o_look_rdata = {23'b0, i_lock, 5'b0, i_lock_state};
        OFS_RESTART_COUNT:      o_look_rdata = i_restart_count;
        OFS_IRQ_RAW:            o_look_rdata = 32'(i_irq_raw);
        OFS_IRQ_STATUS:         o_look_rdata = 32'(i_irq_raw & i_irq_enable);
        OFS_IRQ_ENABLE:         o_look_rdata = 32'(i_irq_enable);
        OFS_FE_STATUS: begin
          o_look_rdata[31]    = i_fe_status.agc_lock;
          o_look_rdata[27:16] = i_fe_status.agc_gain;
          o_look_rdata[11:0]  = i_fe_status.adc_power;
        end
        OFS_FE_CLIP_COUNT:      o_look_rdata = i_fe_status.clip_count;
        OFS_ACQ_STATUS: begin
          o_look_rdata[20:16] = i_acq_status.int_offset;
          o_look_rdata[13]    = i_acq_status.int_fail;
          o_look_rdata[12]    = i_acq_status.int_done;
          o_look_rdata[9:8]   = i_acq_status.guard;
          o_look_rdata[4]     = i_acq_status.mode;
          o_look_rdata[0]     = i_acq_status.found;
        end
        OFS_FFT_OVERRUN:        o_look_rdata = i_fft_status.overrun_count;
        OFS_IR_DROPS:           o_look_rdata = i_fft_status.ir_drop_count;
        OFS_CHEST_STATUS: begin
          o_look_rdata[2] = i_chest_status.est_valid;
          o_look_rdata[1] = i_chest_status.pilot_phase_fail;
          o_look_rdata[0] = i_chest_status.pilot_phase_ok;
        end
        OFS_SDM_ERASED:         o_look_rdata = i_sdm_status.erased_count;
        OFS_BER_ERRORS:         o_look_rdata = i_vit_status.ber_errors;
        OFS_BER_BITS:           o_look_rdata = i_vit_status.ber_bits;
        OFS_OUTER_STATUS:       o_look_rdata[0] = i_outer_status.sync;
        OFS_PACKET_COUNT:       o_look_rdata = i_outer_status.packet_count;
        OFS_CORRECTED_BYTES:    o_look_rdata = i_outer_status.corrected_bytes;
        OFS_CORRECTED_BITS:     o_look_rdata = i_outer_status.corrected_bits;
        OFS_UNCORRECTABLE:      o_look_rdata = i_outer_status.uncorrectable;
        OFS_DROP_COUNT:         o_look_rdata = i_outer_status.drop_count;
        OFS_TPS_STATUS: begin
          o_look_rdata[8]   = i_tps_status.phase_mismatch;
          o_look_rdata[5:4] = i_tps_status.frame_number;
          o_look_rdata[1]   = i_tps_status.superframe_sync;
          o_look_rdata[0]   = i_tps_status.frame_sync;
        end
        OFS_TPS_BITS0:          o_look_rdata = i_tps_status.bits[31:0];
        OFS_TPS_BITS1:          o_look_rdata = i_tps_status.bits[63:32];
        OFS_TPS_BITS2:          o_look_rdata[2:0] = i_tps_status.bits[66:64];
        OFS_TPS_FRAMES:         o_look_rdata = i_tps_status.frame_count;
        OFS_CAR_ERROR:          o_look_rdata = i_trk_status.car_error;
        OFS_CAR_INTEG:          o_look_rdata = i_trk_status.car_integ;
        OFS_SAM_ERROR:          o_look_rdata = i_trk_status.sam_error;
        OFS_SAM_INTEG:          o_look_rdata = i_trk_status.sam_integ;
        OFS_TIM_ERROR:          o_look_rdata = i_trk_status.tim_error;
        OFS_TIM_INTEG:          o_look_rdata = i_trk_status.tim_integ;
        OFS_LOOP_STATUS: begin
          o_look_rdata[28:16] = i_trk_status.win_shift;
          o_look_rdata[3]     = i_trk_status.tim_fit;
          o_look_rdata[2]     = i_trk_status.tim_lock;
          o_look_rdata[1]     = i_trk_status.sam_lock;
          o_look_rdata[0]     = i_trk_status.car_lock;
        end
        OFS_TIM_ANCHOR: begin
          o_look_rdata[23:16] = read_margin_r;
          o_look_rdata[11:8] = read_log2_r;
          o_look_rdata[7:0] = tim_anchor_r;
          o_look_error        = i_look_write &&
              ((i_look_strb[0] && (i_look_wdata[7:0] == '0)) ||
               (i_look_strb[1] && (i_look_wdata[11:8] > READ_LOG2_MAX)));
        end
        OFS_TIM_READING: begin
          o_look_rdata[31] = i_trk_status.read_valid;
          o_look_rdata[23:16] = i_trk_status.read_moves;
          o_look_rdata[13:0] = i_trk_status.read_centroid;
        end
        OFS_EXTENT: begin
          o_look_rdata[31]    = i_trk_status.extent.valid;
          o_look_rdata[28:16] = i_trk_status.extent.span;
          o_look_rdata[13:0]  = i_trk_status.extent.centre;
        end
        OFS_NCO_WORD: begin
          o_look_rdata = {
            {(32 - NCO_WORD_W) {i_trk_status.nco_word[NCO_WORD_W-1]}}, i_trk_status.nco_word
          };
        end
        OFS_SFO_WORD: begin
          o_look_rdata = {
            {(32 - SFO_WORD_W) {i_trk_status.sfo_word[SFO_WORD_W-1]}}, i_trk_status.sfo_word
          };
        end
        OFS_MEAS_CMD:           o_look_rdata = '0;
        OFS_MER_SYMBOL: begin
          o_look_rdata[31]   = i_meas_status.symbol_valid;
          o_look_rdata[15:0] = i_meas_status.symbol_db;
        end
        OFS_MER_AVERAGE: begin
          o_look_rdata[31]   = i_meas_status.average_valid;
          o_look_rdata[15:0] = i_meas_status.average_db;
        end
        OFS_MER_SIGNAL:         o_look_rdata = i_meas_status.signal_sum;
        OFS_MER_ERROR:          o_look_rdata = i_meas_status.error_sum;
        OFS_NOISE_VAR:          o_look_rdata = i_meas_status.noise_var;
        OFS_MEAS_STATUS: begin
          o_look_rdata[2] = i_meas_status.capture_busy;
          o_look_rdata[1] = i_meas_status.carrier_done;
          o_look_rdata[0] = i_meas_status.carrier_busy;
        end
        OFS_STAT_BER_ERRORS:    o_look_rdata = i_stat_counts.ber_errors;
        OFS_STAT_BER_BITS:      o_look_rdata = i_stat_counts.ber_bits;
        OFS_STAT_RS_BYTES:      o_look_rdata = i_stat_counts.rs_bytes;
        OFS_STAT_RS_BITS:       o_look_rdata = i_stat_counts.rs_bits;
        OFS_STAT_UNCORRECTABLE: o_look_rdata = i_stat_counts.uncorrectable;
        OFS_STAT_PACKETS:       o_look_rdata = i_stat_counts.packets;
        OFS_STAT_DROPS:         o_look_rdata = i_stat_counts.drops;
        default:                o_look_error = 1'b1;
      endcase
    end
  end

  // status bits that only the lock state machine and interrupts use
  logic unused_status;

  assign unused_status = ^{i_acq_status.mode_change, i_vit_status.ber_done,
                           i_vit_status.total_errors, i_vit_status.total_bits,
                           i_outer_status.delivering, i_outer_status.drop_pulse,
                           i_trk_status.reacquiring,
                           i_tps_status.frame_pulse,
                           i_meas_status.carrier_pulse, i_meas_status.capture_pulse};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_fields_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_cfg.constellation != 2'd3) && (o_cfg.rate <= RATE_7_8) && (o_tick_clocks != '0);
  endproperty
  a_fields_legal :
  assert property (p_fields_legal)
  else $error("cdm_ctrl_regs: illegal value held in a field");

  property p_unit_fields_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_cfg.tps_confirm != '0) && (o_cfg.tps_miss != '0) && (o_cfg.tps_frame_num_pos != '0) &&
      (o_cfg.tps_frame_num_pos <= 7'd66) && (o_cfg.car_cfg.lock_count != '0) &&
      (o_cfg.sam_cfg.lock_count != '0) && (o_cfg.tim_cfg.lock_count != '0) &&
      (o_cfg.tim_max_step != '0) && (o_cfg.mer_carrier_log2 <= 4'd10) &&
      (o_cfg.mer_avg_log2 <= 4'd8) && (o_cfg.capture_stride != '0) &&
      (o_cfg.capture_kind != 2'd3) && (o_cfg.stat_symbols != '0) &&
      (o_cfg.acq_edge_frac >= EDGE_FRAC_MIN) && (o_cfg.tim_cfg.acq_kp != '0) &&
      (o_cfg.tim_cfg.trk_kp != '0);
  endproperty
  a_unit_fields_legal :
  assert property (p_unit_fields_legal)
  else
    $error(
        "cdm_ctrl_regs: illegal value held in an acquisition, TPS, loop, measurement or window field"
    );

  property p_anchor_forget_legal;
    @(posedge i_clk) disable iff (!i_rst_n) tim_anchor_r != '0;
  endproperty
  a_anchor_forget_legal :
  assert property (p_anchor_forget_legal)
  else $error("cdm_ctrl_regs: TIM_ANCHOR.forget held at 0");

  property p_hold_fields_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
      (read_log2_r <= READ_LOG2_MAX) && (o_cfg.phase_run != '0) && (o_cfg.sync_other != '0) &&
      (o_cfg.sync_hold != '0);
  endproperty
  a_hold_fields_legal :
  assert property (p_hold_fields_legal)
  else $error("cdm_ctrl_regs: illegal value held in a reading, pilot phase or outer sync field");

  // Seeds reset to 0 until loaded, and no write can return them to 0. The
  // first edge after a reset is left out, because a reset of one cycle leaves
  // $past with the seed loaded before it.
  property p_seeds_kept;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> (($past(
        o_cfg.pilot_seed
    ) == '0) || (o_cfg.pilot_seed != '0)) && (($past(
        o_cfg.ed_seed
    ) == '0) || (o_cfg.ed_seed != '0)) && (($past(
        o_cfg.tps_sync_word
    ) == '0) || (o_cfg.tps_sync_word != '0));
  endproperty
  a_seeds_kept :
  assert property (p_seeds_kept)
  else $error("cdm_ctrl_regs: a loaded seed or sync word returned to 0");

  for (genvar step = 0; step < TIMEOUT_STEPS; step++) begin : g_timeout_check
    a_timeout_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_timeout[step] != '0)
    else $error("cdm_ctrl_regs: zero timeout held for step %0d", step);
  end

  property p_no_illegal_write;
    @(posedge i_clk) disable iff (!i_rst_n) (i_wr && wr_hit) |-> word_legal(
        wr_index, wr_merged[27:0], i_wr_strb[1:0]
    );
  endproperty
  a_no_illegal_write :
  assert property (p_no_illegal_write)
  else $error("cdm_ctrl_regs: write of an illegal value reached the register");

  property p_det_windows_legal;
    @(posedge i_clk) disable iff (!i_rst_n) window_legal(
        car_det_r[3:0]
    ) && window_legal(
        sam_det_r[3:0]
    );
  endproperty
  a_det_windows_legal :
  assert property (p_det_windows_legal)
  else $error("cdm_ctrl_regs: detector window outside 4 to 8 held");
`endif

endmodule
