// =============================================================================
// tb.sv : cdm_ctrl registers, tables and APB against a shadow model
// =============================================================================

module tb;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;

  localparam int unsigned RANDOM_TRANSFERS = 6000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design and models
  // ---------------------------------------------------------------------------
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic          [17:0] paddr;
  logic          [31:0] pwdata;
  logic          [ 3:0] pstrb;
  logic          [ 2:0] pprot;
  logic                 pready;
  logic          [31:0] prdata;
  logic                 pslverr;

  cfg_t                 cfg;
  logic                 flush;
  logic                 agc_restart;
  logic                 acq_start;
  logic                 int_start;
  logic                 int_search;
  logic                 lock;
  logic                 irq;
  cfg_req_t             cfg_req;
  cfg_rsp_t             sdm_rsp;
  cfg_rsp_t             chest_rsp;
  cfg_rsp_t             eqm_rsp;
  logic                 carrier_arm;
  logic                 capture_start;
  pos_rd_req_t          pos_req      [POS_PORTS];
  pos_rd_data_t         pos_data     [POS_PORTS];
  fe_status_t           fe_status;
  acq_status_t          acq_status;
  fft_status_t          fft_status;
  chest_status_t        chest_status;
  sdm_status_t          sdm_status;
  vit_status_t          vit_status;
  outer_status_t        outer_status;
  tps_status_t          tps_status;
  trk_status_t          trk_status;
  meas_status_t         meas_status;

  ctrl_apb_master apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  ctrl_bank_model #(
      .OWNER(0)
  ) sdm_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (cfg_req),
      .rsp  (sdm_rsp)
  );

  ctrl_bank_model #(
      .OWNER(1)
  ) chest_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (cfg_req),
      .rsp  (chest_rsp)
  );

  ctrl_bank_model #(
      .OWNER(2)
  ) eqm_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (cfg_req),
      .rsp  (eqm_rsp)
  );

  cdm_ctrl dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_pready       (pready),
      .o_prdata       (prdata),
      .o_pslverr      (pslverr),
      .o_cfg          (cfg),
      .o_flush        (flush),
      .o_agc_restart  (agc_restart),
      .o_acq_start    (acq_start),
      .o_int_start    (int_start),
      .o_int_search   (int_search),
      .o_lock         (lock),
      .o_irq          (irq),
      .o_carrier_arm  (carrier_arm),
      .o_capture_start(capture_start),
      .i_symbol_tick  (1'b0),
      .o_gain_hold    (),
      .o_bb_band      (),
      .o_bb_hyst      (),
      .o_tuner_band   (),
      .i_gain_step    (1'b0),
      .i_tuner_step   (1'b0),
      .o_cfg_req      (cfg_req),
      .i_sdm_cfg_rsp  (sdm_rsp),
      .i_chest_cfg_rsp(chest_rsp),
      .i_eqm_cfg_rsp  (eqm_rsp),
      .i_pos_req      (pos_req),
      .o_pos_data     (pos_data),
      .i_fe_status    (fe_status),
      .i_acq_status   (acq_status),
      .i_fft_status   (fft_status),
      .i_chest_status (chest_status),
      .i_sdm_status   (sdm_status),
      .i_vit_status   (vit_status),
      .i_outer_status (outer_status),
      .i_tps_status   (tps_status),
      .i_trk_status   (trk_status),
      .i_meas_status  (meas_status)
  );

  // ---------------------------------------------------------------------------
  // Address map from the specification
  // ---------------------------------------------------------------------------
  typedef enum {
    T_REG,
    T_POS,
    T_BANK,
    T_NONE
  } target_e;

  typedef struct {
    target_e     target;
    int          reg_index;  // register list index, -1 for an unassigned offset
    int          list;       // position list 0 to 3
    table_e      table_id;
    int unsigned word;
    bit          read_only;
  } decode_t;

  int unsigned pos_words[4] = '{
      TABLE_CP_2K_WORDS,
      TABLE_CP_8K_WORDS,
      TABLE_TPS_2K_WORDS,
      TABLE_TPS_8K_WORDS
  };

  function automatic int reg_index(input logic [17:0] addr);
    for (int index = 0; index < REG_COUNT; index++) begin
      if (REG_OFFSET[index] == {14'b0, addr[11:2], 2'b00}) return index;
    end
    return -1;
  endfunction

  function automatic decode_t decode(input logic [17:0] addr);
    decode_t     result;
    int unsigned byte_addr;
    byte_addr        = {addr[17:2], 2'b00};
    result.target    = T_NONE;
    result.reg_index = -1;
    result.list      = 0;
    result.table_id  = TABLE_HQ_2K;
    result.word      = 0;
    result.read_only = 1'b0;
    if (byte_addr < 32'h1000) begin
      result.reg_index = reg_index(addr);
      result.target    = (result.reg_index >= 0) ? T_REG : T_NONE;
    end else if (byte_addr >= TABLE_CP_2K_BASE && byte_addr < TABLE_CP_2K_BASE + 32'h1000) begin
      result.list   = (byte_addr - TABLE_CP_2K_BASE) / 32'h400;
      result.word   = ((byte_addr - TABLE_CP_2K_BASE) % 32'h400) / 4;
      result.target = (result.word < pos_words[result.list]) ? T_POS : T_NONE;
    end else begin
      table_e ids[8] = '{
          TABLE_PERM_QPSK,
          TABLE_PERM_16QAM,
          TABLE_PERM_64QAM,
          TABLE_HQ_2K,
          TABLE_HQ_8K,
          TABLE_INTERP,
          TABLE_CARRIER_MER,
          TABLE_CAPTURE
      };
      int unsigned bases[8] = '{
          TABLE_PERM_QPSK_BASE,
          TABLE_PERM_16QAM_BASE,
          TABLE_PERM_64QAM_BASE,
          TABLE_HQ_2K_BASE,
          TABLE_HQ_8K_BASE,
          TABLE_INTERP_BASE,
          TABLE_CARRIER_MER_BASE,
          TABLE_CAPTURE_BASE
      };
      int unsigned words[8] = '{
          TABLE_PERM_QPSK_WORDS,
          TABLE_PERM_16QAM_WORDS,
          TABLE_PERM_64QAM_WORDS,
          TABLE_HQ_2K_WORDS,
          TABLE_HQ_8K_WORDS,
          TABLE_INTERP_WORDS,
          TABLE_CARRIER_MER_WORDS,
          TABLE_CAPTURE_WORDS
      };
      for (int entry = 0; entry < 8; entry++) begin
        if (byte_addr >= bases[entry] && byte_addr < bases[entry] + 4 * words[entry]) begin
          result.target    = T_BANK;
          result.table_id  = ids[entry];
          result.word      = (byte_addr - bases[entry]) / 4;
          result.read_only = (entry >= 6);
        end
      end
    end
    return result;
  endfunction

  function automatic logic [31:0] lane_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // illegal values of the specification
  function automatic bit legal(input int index, input logic [31:0] value, input logic [3:0] strb);
    unique case (REG_OFFSET[index])
      TX_CFG: begin
        return ((value & TX_CFG_CONSTELLATION_MASK) >> TX_CFG_CONSTELLATION_SHIFT) != 3 &&
               ((value & TX_CFG_RATE_MASK) >> TX_CFG_RATE_SHIFT) < 5;
      end
      // a seed is judged only when one of its lanes is written
      CHEST_CFG: begin
        return ((value & CHEST_CFG_PILOT_SEED_MASK) != 0 || strb[1:0] == 2'b00) &&
               (value & CHEST_CFG_PHASE_RUN_MASK) != 0;
      end
      ED_SEED:     return (value & ED_SEED_ED_SEED_MASK) != 0 || strb[1:0] == 2'b00;
      TPS_SYNC:    return (value & TPS_SYNC_TPS_SYNC_WORD_MASK) != 0 || strb[1:0] == 2'b00;
      TICK_CLOCKS: return (value & TICK_CLOCKS_CLOCKS_MASK) != 0;
      TO_AGC, TO_CP, TO_INT, TO_LOOP, TO_FILL, TO_SYNC: begin
        return (value & TO_AGC_SYMBOLS_MASK) != 0;
      end
      TPS_CFG: begin
        int unsigned position;
        position = (value & TPS_CFG_FRAME_NUM_POS_MASK) >> TPS_CFG_FRAME_NUM_POS_SHIFT;
        return (value & TPS_CFG_FRAME_CONFIRM_MASK) != 0 &&
               (value & TPS_CFG_FRAME_MISS_MASK) != 0 && position != 0 && position < 67;
      end
      CAR_LOCK:    return (value & CAR_LOCK_COUNT_MASK) != 0;
      SAM_LOCK:    return (value & SAM_LOCK_COUNT_MASK) != 0;
      TIM_LOCK:    return (value & TIM_LOCK_COUNT_MASK) != 0;
      TIM_CFG:     return (value & TIM_CFG_MAX_STEP_MASK) != 0;
      ACQ_CFG: begin
        return ((value & ACQ_CFG_ACQ_EDGE_FRAC_MASK) >> ACQ_CFG_ACQ_EDGE_FRAC_SHIFT) >= 171;
      end
      TIM_GAIN: begin
        return (value & TIM_GAIN_ACQ_KP_MASK) != 0 && (value & TIM_GAIN_TRK_KP_MASK) != 0;
      end
      MER_CFG: begin
        return ((value & MER_CFG_CARRIER_LOG2_MASK) >> MER_CFG_CARRIER_LOG2_SHIFT) < 11 &&
               ((value & MER_CFG_AVG_LOG2_MASK) >> MER_CFG_AVG_LOG2_SHIFT) < 9;
      end
      CAPTURE_CFG: begin
        return (value & CAPTURE_CFG_STRIDE_MASK) != 0 &&
               ((value & CAPTURE_CFG_KIND_MASK) >> CAPTURE_CFG_KIND_SHIFT) != 3;
      end
      STAT_CFG:    return (value & STAT_CFG_SYMBOLS_MASK) != 0;
      CAR_DET, SAM_DET: begin
        return ((value & CAR_DET_WINDOW_LOG2_MASK) >> CAR_DET_WINDOW_LOG2_SHIFT) inside {[4 : 8]};
      end
      TIM_ANCHOR: begin
        return (value & TIM_ANCHOR_FORGET_MASK) != 0 &&
               ((value & TIM_ANCHOR_READ_LOG2_MASK) >> TIM_ANCHOR_READ_LOG2_SHIFT) <= 8;
      end
      OUTER_SYNC: begin
        return (value & OUTER_SYNC_SYNC_OTHER_MASK) != 0 && (value & OUTER_SYNC_SYNC_HOLD_MASK) != 0;
      end
      default:     return 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow model
  // ---------------------------------------------------------------------------
  logic        [31:0] shadow                                   [REG_COUNT];
  logic        [12:0] pos_shadow                               [        4] [256];
  logic        [31:0] bank_shadow                              [int];
  logic        [ 7:0] irq_raw;
  int unsigned        model_state;
  int unsigned        errors = 0;

  function automatic int bank_key(input table_e table_id, input int unsigned word);
    return int'(table_id) * 65536 + int'(word);
  endfunction

  function automatic logic [31:0] bank_expected(input table_e table_id, input int unsigned word);
    int key;
    key = bank_key(table_id, word);
    return bank_shadow.exists(key) ? bank_shadow[key] : sdm_bank.initial_word(key);
  endfunction

  function automatic void model_reset();
    for (int index = 0; index < REG_COUNT; index++) shadow[index] = REG_RESET[index];
    for (int list = 0; list < 4; list++) begin
      for (int word = 0; word < 256; word++) pos_shadow[list][word] = '0;
    end
    irq_raw = '0;
  endfunction

  function automatic int index_of(input int unsigned offset);
    return reg_index(18'(offset));
  endfunction

  // read value of a register from the model and the status inputs
  function automatic logic [31:0] reg_expected(input int index);
    logic [31:0] value;
    value = '0;
    unique case (REG_OFFSET[index])
      LOCK_STATE:      value = 32'(model_state);
      RESTART_COUNT:   value = '0;
      IRQ_RAW:         value = 32'(irq_raw);
      IRQ_STATUS:      value = 32'(irq_raw) & shadow[index_of(IRQ_ENABLE)];
      FE_STATUS: begin
        value = (32'(fe_status.agc_lock) << FE_STATUS_AGC_LOCK_SHIFT) |
                (32'(fe_status.agc_gain) << FE_STATUS_AGC_GAIN_SHIFT) |
                (32'(fe_status.adc_power) << FE_STATUS_ADC_POWER_SHIFT);
      end
      FE_CLIP_COUNT:   value = fe_status.clip_count;
      ACQ_STATUS: begin
        value = ({27'b0, acq_status.int_offset} << ACQ_STATUS_INT_OFFSET_SHIFT) |
                (32'(acq_status.int_fail) << ACQ_STATUS_INT_FAIL_SHIFT) |
                (32'(acq_status.int_done) << ACQ_STATUS_INT_DONE_SHIFT) |
                (32'(acq_status.guard) << ACQ_STATUS_GUARD_SHIFT) |
                (32'(acq_status.mode) << ACQ_STATUS_MODE_SHIFT) |
                (32'(acq_status.found) << ACQ_STATUS_FOUND_SHIFT);
      end
      FFT_OVERRUN:     value = fft_status.overrun_count;
      IR_DROPS:        value = fft_status.ir_drop_count;
      CHEST_STATUS: begin
        value = (32'(chest_status.est_valid) << CHEST_STATUS_EST_VALID_SHIFT) |
                (32'(chest_status.pilot_phase_fail) << CHEST_STATUS_PILOT_PHASE_FAIL_SHIFT) |
                (32'(chest_status.pilot_phase_ok) << CHEST_STATUS_PILOT_PHASE_OK_SHIFT);
      end
      SDM_ERASED:      value = sdm_status.erased_count;
      BER_ERRORS:      value = vit_status.ber_errors;
      BER_BITS:        value = vit_status.ber_bits;
      OUTER_STATUS:    value = 32'(outer_status.sync) << OUTER_STATUS_SYNC_SHIFT;
      PACKET_COUNT:    value = outer_status.packet_count;
      CORRECTED_BYTES: value = outer_status.corrected_bytes;
      CORRECTED_BITS:  value = outer_status.corrected_bits;
      UNCORRECTABLE:   value = outer_status.uncorrectable;
      DROP_COUNT:      value = outer_status.drop_count;
      TPS_STATUS: begin
        value = (32'(tps_status.phase_mismatch) << TPS_STATUS_PHASE_MISMATCH_SHIFT) |
                (32'(tps_status.frame_number) << TPS_STATUS_FRAME_NUMBER_SHIFT) |
                (32'(tps_status.superframe_sync) << TPS_STATUS_SUPERFRAME_SYNC_SHIFT) |
                (32'(tps_status.frame_sync) << TPS_STATUS_FRAME_SYNC_SHIFT);
      end
      TPS_BITS0:       value = tps_status.bits[31:0];
      TPS_BITS1:       value = tps_status.bits[63:32];
      TPS_BITS2:       value = 32'(tps_status.bits[66:64]);
      TPS_FRAMES:      value = tps_status.frame_count;
      CAR_ERROR:       value = trk_status.car_error;
      CAR_INTEG:       value = trk_status.car_integ;
      SAM_ERROR:       value = trk_status.sam_error;
      SAM_INTEG:       value = trk_status.sam_integ;
      TIM_ERROR:       value = trk_status.tim_error;
      TIM_INTEG:       value = trk_status.tim_integ;
      LOOP_STATUS: begin
        value = (32'(trk_status.win_shift) << LOOP_STATUS_WIN_SHIFT_SHIFT) |
                (32'(trk_status.tim_lock) << LOOP_STATUS_TIM_LOCK_SHIFT) |
                (32'(trk_status.sam_lock) << LOOP_STATUS_SAM_LOCK_SHIFT) |
                (32'(trk_status.car_lock) << LOOP_STATUS_CAR_LOCK_SHIFT);
      end
      EXTENT: begin
        value = (32'(trk_status.extent.valid) << EXTENT_VALID_SHIFT) |
                (32'(trk_status.extent.span) << EXTENT_SPAN_SHIFT) |
                ((32'(trk_status.extent.centre) << EXTENT_CENTRE_SHIFT) & EXTENT_CENTRE_MASK);
      end
      DOPPLER: begin
        value = (32'(trk_status.doppler_valid) << DOPPLER_VALID_SHIFT) |
                (32'(trk_status.doppler_spread) << DOPPLER_SPREAD_SHIFT);
      end
      NCO_WORD:        value = 32'(signed'(trk_status.nco_word));
      SFO_WORD:        value = 32'(signed'(trk_status.sfo_word));
      MER_SYMBOL: begin
        value = (32'(meas_status.symbol_valid) << MER_SYMBOL_VALID_SHIFT) |
                (32'(meas_status.symbol_db) << MER_SYMBOL_DB_SHIFT);
      end
      MER_AVERAGE: begin
        value = (32'(meas_status.average_valid) << MER_AVERAGE_VALID_SHIFT) |
                (32'(meas_status.average_db) << MER_AVERAGE_DB_SHIFT);
      end
      MER_SIGNAL:      value = meas_status.signal_sum;
      MER_ERROR:       value = meas_status.error_sum;
      NOISE_VAR:       value = meas_status.noise_var;
      MEAS_STATUS: begin
        value = (32'(meas_status.capture_busy) << MEAS_STATUS_CAPTURE_BUSY_SHIFT) |
                (32'(meas_status.carrier_done) << MEAS_STATUS_CARRIER_DONE_SHIFT) |
                (32'(meas_status.carrier_busy) << MEAS_STATUS_CARRIER_BUSY_SHIFT);
      end
      // no FFT window runs in this test, so no statistics window completes
      STAT_BER_ERRORS, STAT_BER_BITS, STAT_RS_BYTES, STAT_RS_BITS, STAT_UNCORRECTABLE,
      STAT_PACKETS, STAT_DROPS: begin
        value = REG_RESET[index];
      end
      default: begin
        value = shadow[index] & (REG_RW_MASK[index] | REG_RO_MASK[index]);
      end
    endcase
    return value;
  endfunction

  function automatic logic [31:0] field(input int unsigned offset, input logic [31:0] mask,
                                        input int unsigned shift);
    return (shadow[index_of(offset)] & mask) >> shift;
  endfunction

  function automatic loop_cfg_t loop_expected(input int unsigned gain, input int unsigned lock);
    loop_cfg_t expected;
    expected.acq_kp = field(gain, CAR_GAIN_ACQ_KP_MASK, CAR_GAIN_ACQ_KP_SHIFT);
    expected.acq_ki = field(gain, CAR_GAIN_ACQ_KI_MASK, CAR_GAIN_ACQ_KI_SHIFT);
    expected.acq_kr = field(gain, CAR_GAIN_ACQ_KR_MASK, CAR_GAIN_ACQ_KR_SHIFT);
    expected.trk_kp = field(gain, CAR_GAIN_TRK_KP_MASK, CAR_GAIN_TRK_KP_SHIFT);
    expected.trk_ki = field(gain, CAR_GAIN_TRK_KI_MASK, CAR_GAIN_TRK_KI_SHIFT);
    expected.trk_kr = field(gain, CAR_GAIN_TRK_KR_MASK, CAR_GAIN_TRK_KR_SHIFT);
    expected.lock_thr = field(lock, CAR_LOCK_THRESHOLD_MASK, CAR_LOCK_THRESHOLD_SHIFT);
    expected.lock_count = field(lock, CAR_LOCK_COUNT_MASK, CAR_LOCK_COUNT_SHIFT);
    return expected;
  endfunction

  // every unit-facing field drives the cfg_t field of the same name
  function automatic void check_cfg();
    cfg_t expected;
    expected.mode = mode_e'(field(TX_CFG, TX_CFG_MODE_MASK, TX_CFG_MODE_SHIFT));
    expected.guard = guard_e'(field(TX_CFG, TX_CFG_GUARD_MASK, TX_CFG_GUARD_SHIFT));
    expected.bandwidth = bandwidth_e'(field(TX_CFG, TX_CFG_BANDWIDTH_MASK, TX_CFG_BANDWIDTH_SHIFT));
    expected.constellation =
        const_e'(field(TX_CFG, TX_CFG_CONSTELLATION_MASK, TX_CFG_CONSTELLATION_SHIFT));
    expected.rate = rate_e'(field(TX_CFG, TX_CFG_RATE_MASK, TX_CFG_RATE_SHIFT));
    expected.auto_mode = field(TX_CFG, TX_CFG_AUTO_MODE_MASK, TX_CFG_AUTO_MODE_SHIFT);
    expected.agc_target = field(AGC_CFG, AGC_CFG_AGC_TARGET_MASK, AGC_CFG_AGC_TARGET_SHIFT);
    expected.agc_window_log2 =
        field(AGC_CFG, AGC_CFG_AGC_WINDOW_LOG2_MASK, AGC_CFG_AGC_WINDOW_LOG2_SHIFT);
    expected.agc_gain_shift =
        field(AGC_CFG, AGC_CFG_AGC_GAIN_SHIFT_MASK, AGC_CFG_AGC_GAIN_SHIFT_SHIFT);
    expected.agc_lock_band =
        field(AGC_LOCK, AGC_LOCK_AGC_LOCK_BAND_MASK, AGC_LOCK_AGC_LOCK_BAND_SHIFT);
    expected.agc_hold = field(AGC_LOCK, AGC_LOCK_AGC_HOLD_MASK, AGC_LOCK_AGC_HOLD_SHIFT);
    expected.dc_shift = field(AGC_LOCK, AGC_LOCK_DC_SHIFT_MASK, AGC_LOCK_DC_SHIFT_SHIFT);
    expected.agc_gain_init =
        field(AGC_INIT, AGC_INIT_AGC_GAIN_INIT_MASK, AGC_INIT_AGC_GAIN_INIT_SHIFT);
    expected.bb_target = field(BB_CFG, BB_CFG_BB_TARGET_MASK, BB_CFG_BB_TARGET_SHIFT);
    expected.acq_edge_frac =
        field(ACQ_CFG, ACQ_CFG_ACQ_EDGE_FRAC_MASK, ACQ_CFG_ACQ_EDGE_FRAC_SHIFT);
    expected.acq_confirm = field(ACQ_CFG, ACQ_CFG_ACQ_CONFIRM_MASK, ACQ_CFG_ACQ_CONFIRM_SHIFT);
    expected.acq_margin = field(ACQ_CFG, ACQ_CFG_ACQ_MARGIN_MASK, ACQ_CFG_ACQ_MARGIN_SHIFT);
    expected.acq_avg_log2 = field(ACQ_CFG, ACQ_CFG_ACQ_AVG_LOG2_MASK, ACQ_CFG_ACQ_AVG_LOG2_SHIFT);
    expected.int_ratio = field(INT_CFG, INT_CFG_INT_RATIO_MASK, INT_CFG_INT_RATIO_SHIFT);
    expected.pilot_seed = field(CHEST_CFG, CHEST_CFG_PILOT_SEED_MASK, CHEST_CFG_PILOT_SEED_SHIFT);
    expected.interp_set = field(CHEST_CFG, CHEST_CFG_INTERP_SET_MASK, CHEST_CFG_INTERP_SET_SHIFT);
    expected.ber_window_log2 =
        field(OUTER_CFG, OUTER_CFG_BER_WINDOW_LOG2_MASK, OUTER_CFG_BER_WINDOW_LOG2_SHIFT);
    expected.sync_confirm =
        field(OUTER_CFG, OUTER_CFG_SYNC_CONFIRM_MASK, OUTER_CFG_SYNC_CONFIRM_SHIFT);
    expected.sync_other =
        field(OUTER_SYNC, OUTER_SYNC_SYNC_OTHER_MASK, OUTER_SYNC_SYNC_OTHER_SHIFT);
    expected.sync_hold = field(OUTER_SYNC, OUTER_SYNC_SYNC_HOLD_MASK, OUTER_SYNC_SYNC_HOLD_SHIFT);
    expected.phase_run = field(CHEST_CFG, CHEST_CFG_PHASE_RUN_MASK, CHEST_CFG_PHASE_RUN_SHIFT);
    expected.ed_seed = field(ED_SEED, ED_SEED_ED_SEED_MASK, ED_SEED_ED_SEED_SHIFT);
    expected.tps_sync_word =
        field(TPS_SYNC, TPS_SYNC_TPS_SYNC_WORD_MASK, TPS_SYNC_TPS_SYNC_WORD_SHIFT);
    expected.tps_confirm = field(TPS_CFG, TPS_CFG_FRAME_CONFIRM_MASK, TPS_CFG_FRAME_CONFIRM_SHIFT);
    expected.tps_miss = field(TPS_CFG, TPS_CFG_FRAME_MISS_MASK, TPS_CFG_FRAME_MISS_SHIFT);
    expected.tps_frame_num_pos =
        field(TPS_CFG, TPS_CFG_FRAME_NUM_POS_MASK, TPS_CFG_FRAME_NUM_POS_SHIFT);
    expected.need_frame = field(LOCK_CFG, LOCK_CFG_NEED_FRAME_MASK, LOCK_CFG_NEED_FRAME_SHIFT);
    expected.loop_wait = field(LOCK_CFG, LOCK_CFG_LOOP_WAIT_MASK, LOCK_CFG_LOOP_WAIT_SHIFT);
    expected.car_cfg = loop_expected(CAR_GAIN, CAR_LOCK);
    expected.sam_cfg = loop_expected(SAM_GAIN, SAM_LOCK);
    expected.tim_cfg = loop_expected(TIM_GAIN, TIM_LOCK);
    expected.tim_level = field(TIM_CFG, TIM_CFG_LEVEL_MASK, TIM_CFG_LEVEL_SHIFT);
    expected.tim_max_step = field(TIM_CFG, TIM_CFG_MAX_STEP_MASK, TIM_CFG_MAX_STEP_SHIFT);
    expected.tim_hold = field(TIM_CFG, TIM_CFG_HOLD_MASK, TIM_CFG_HOLD_SHIFT);
    expected.tim_forget = field(TIM_ANCHOR, TIM_ANCHOR_FORGET_MASK, TIM_ANCHOR_FORGET_SHIFT);
    expected.tim_read_log2 =
        field(TIM_ANCHOR, TIM_ANCHOR_READ_LOG2_MASK, TIM_ANCHOR_READ_LOG2_SHIFT);
    expected.tim_read_margin =
        field(TIM_ANCHOR, TIM_ANCHOR_READ_MARGIN_MASK, TIM_ANCHOR_READ_MARGIN_SHIFT);
    expected.interp_force =
        field(CHEST_CFG, CHEST_CFG_INTERP_FORCE_MASK, CHEST_CFG_INTERP_FORCE_SHIFT);
    expected.interp_thr0 = field(INTERP_THR0, INTERP_THR0_THR0_MASK, INTERP_THR0_THR0_SHIFT);
    expected.interp_thr1 = field(INTERP_THR0, INTERP_THR0_THR1_MASK, INTERP_THR0_THR1_SHIFT);
    expected.interp_thr2 = field(INTERP_THR1, INTERP_THR1_THR2_MASK, INTERP_THR1_THR2_SHIFT);
    expected.mer_avg_log2 = field(MER_CFG, MER_CFG_AVG_LOG2_MASK, MER_CFG_AVG_LOG2_SHIFT);
    expected.mer_carrier_log2 =
        field(MER_CFG, MER_CFG_CARRIER_LOG2_MASK, MER_CFG_CARRIER_LOG2_SHIFT);
    expected.mer_decision_corr =
        field(MER_CFG, MER_CFG_DECISION_CORR_MASK, MER_CFG_DECISION_CORR_SHIFT);
    expected.mer_corr_qpsk = field(MER_CORR0, MER_CORR0_QPSK_MASK, MER_CORR0_QPSK_SHIFT);
    expected.mer_corr_16qam = field(MER_CORR0, MER_CORR0_QAM16_MASK, MER_CORR0_QAM16_SHIFT);
    expected.mer_corr_64qam = field(MER_CORR1, MER_CORR1_QAM64_MASK, MER_CORR1_QAM64_SHIFT);
    expected.est_noise_db[0] = field(EST_NOISE0, EST_NOISE0_DB_MASK, EST_NOISE0_DB_SHIFT);
    expected.est_noise_db[1] = field(EST_NOISE1, EST_NOISE1_DB_MASK, EST_NOISE1_DB_SHIFT);
    expected.est_noise_db[2] = field(EST_NOISE2, EST_NOISE2_DB_MASK, EST_NOISE2_DB_SHIFT);
    expected.est_noise_db[3] = field(EST_NOISE3, EST_NOISE3_DB_MASK, EST_NOISE3_DB_SHIFT);
    expected.est_noise_scale[0] = field(EST_NOISE0, EST_NOISE0_SCALE_MASK, EST_NOISE0_SCALE_SHIFT);
    expected.est_noise_scale[1] = field(EST_NOISE1, EST_NOISE1_SCALE_MASK, EST_NOISE1_SCALE_SHIFT);
    expected.est_noise_scale[2] = field(EST_NOISE2, EST_NOISE2_SCALE_MASK, EST_NOISE2_SCALE_SHIFT);
    expected.est_noise_scale[3] = field(EST_NOISE3, EST_NOISE3_SCALE_MASK, EST_NOISE3_SCALE_SHIFT);
    expected.capture_kind = field(CAPTURE_CFG, CAPTURE_CFG_KIND_MASK, CAPTURE_CFG_KIND_SHIFT);
    expected.capture_stride =
        field(CAPTURE_CFG, CAPTURE_CFG_STRIDE_MASK, CAPTURE_CFG_STRIDE_SHIFT);
    expected.capture_start_carrier =
        field(CAPTURE_CFG, CAPTURE_CFG_START_MASK, CAPTURE_CFG_START_SHIFT);
    expected.stat_symbols = field(STAT_CFG, STAT_CFG_SYMBOLS_MASK, STAT_CFG_SYMBOLS_SHIFT);
    expected.car_det.acc_log2 = field(CAR_DET, CAR_DET_ACC_LOG2_MASK, CAR_DET_ACC_LOG2_SHIFT);
    expected.car_det.window_log2 =
        field(CAR_DET, CAR_DET_WINDOW_LOG2_MASK, CAR_DET_WINDOW_LOG2_SHIFT);
    expected.sam_det.acc_log2 = field(SAM_DET, SAM_DET_ACC_LOG2_MASK, SAM_DET_ACC_LOG2_SHIFT);
    expected.sam_det.window_log2 =
        field(SAM_DET, SAM_DET_WINDOW_LOG2_MASK, SAM_DET_WINDOW_LOG2_SHIFT);
    expected.doppler_avg_log2 =
        field(DOPPLER_CFG, DOPPLER_CFG_AVG_LOG2_MASK, DOPPLER_CFG_AVG_LOG2_SHIFT);
    if (cfg !== expected) begin
      $error("o_cfg %h, expected %h", cfg, expected);
      errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bus monitor: expected values at the setup cycle, checks at completion
  // ---------------------------------------------------------------------------
  bit                 in_transfer;
  decode_t            xfer;
  logic        [31:0] expected_data;
  bit                 expected_error;
  bit                 expected_bank;
  int unsigned        setup_cycle;
  int unsigned        cycle = 0;
  bit                 flush_last;
  bit                 search_entry = 1'b0;
  bit                 search_start = 1'b0;
  int unsigned        search_starts = 0;
  int unsigned        bank_reads_at_setup;
  int unsigned        bank_writes_at_setup;
  int unsigned        collisions             [        8];
  bit                 arm_last = 1'b0;
  bit                 capture_last = 1'b0;
  int unsigned        bank_transfers = 0;
  int unsigned        rmw_transfers = 0;
  int unsigned        error_transfers = 0;
  logic        [12:0] pos_expected           [POS_PORTS];
  bit                 pos_expected_valid;
  bit                 agc_lock_low = 1'b0;
  int unsigned        reset_pready = 0;
  bit                 reset_edge_seen = 1'b0;
  bit                 silent_bank = 1'b0;
  int unsigned        watchdog_transfers = 0;

  function automatic int unsigned bank_accesses();
    return sdm_bank.reads + sdm_bank.writes + chest_bank.reads + chest_bank.writes +
        eqm_bank.reads + eqm_bank.writes;
  endfunction

  function automatic logic [12:0] pos_lookup(input pos_rd_req_t request);
    int list;
    list = (request.list == LIST_TPS ? 2 : 0) + (request.mode == MODE_8K ? 1 : 0);
    return (request.index < pos_words[list]) ? pos_shadow[list][request.index] : '0;
  endfunction

  always @(posedge clk) begin
    logic [31:0] merged;
    logic [ 7:0] events;
    logic [ 7:0] clear;
    bit          complete;
    bit          expected_flush;

    cycle++;
    if (!rst_n) begin
      // a synchronous reset holds PREADY low from its first edge on
      if (pready && reset_edge_seen) reset_pready++;
      reset_edge_seen = 1'b1;
      model_reset();
      in_transfer        = 1'b0;
      flush_last         = 1'b0;
      search_entry       = 1'b0;
      search_start       = 1'b0;
      model_state        = LOCK_STATE_IDLE;
      pos_expected_valid = 1'b0;
      arm_last           = 1'b0;
      capture_last       = 1'b0;
    end else begin
      reset_edge_seen = 1'b0;
      // commands and fields, before this cycle's write lands
      expected_flush  = shadow[index_of(CTRL)][CTRL_SOFT_RESET_SHIFT] || flush_last;
      if (flush !== expected_flush) begin
        $error("o_flush %b, expected %b", flush, expected_flush);
        errors++;
      end
      // a retune enters CP_SEARCH and starts the correlator after its flush
      if (acq_start) search_starts++;
      if (lock !== 1'b0 || acq_start !== search_start || int_search !== 1'b0 || irq !== |(irq_raw &
          shadow[index_of(
              IRQ_ENABLE
          )][7:0])) begin
        $error("command outputs wrong: lock %b acq_start %b int_search %b irq %b", lock, acq_start,
               int_search, irq);
        errors++;
      end
      check_cfg();
      if (carrier_arm !== arm_last || capture_start !== capture_last) begin
        $error("measurement commands %b %b, expected %b %b", carrier_arm, capture_start, arm_last,
               capture_last);
        errors++;
      end
      arm_last     = 1'b0;
      capture_last = 1'b0;
      search_start = search_entry;
      search_entry = 1'b0;

      // position read ports, data one clock after the request
      if (pos_expected_valid) begin
        for (int port = 0; port < POS_PORTS; port++) begin
          if (pos_data[port] !== pos_expected[port]) begin
            $error("position port %0d read %h, expected %h", port, pos_data[port],
                   pos_expected[port]);
            errors++;
          end
        end
      end
      for (int port = 0; port < POS_PORTS; port++) begin
        pos_expected[port] = pos_lookup(pos_req[port]);
      end
      pos_expected_valid = 1'b1;

      // start of a transfer: expected outcome from the model
      if (psel && !in_transfer) begin
        in_transfer         = 1'b1;
        setup_cycle         = cycle;
        xfer                = decode(paddr);
        expected_data       = '0;
        expected_error      = (xfer.target == T_NONE) || (xfer.read_only && pwrite);
        expected_bank       = (xfer.target == T_BANK);
        bank_reads_at_setup = bank_accesses();
        if (xfer.target == T_REG && pwrite) begin
          merged = (shadow[xfer.reg_index] & ~lane_mask(pstrb)) | (pwdata & lane_mask(pstrb));
          expected_error = !legal(xfer.reg_index, merged & REG_RW_MASK[xfer.reg_index], pstrb);
        end else if (xfer.target == T_REG) begin
          expected_data = reg_expected(xfer.reg_index);
        end else if (xfer.target == T_POS && !pwrite) begin
          expected_data = 32'(pos_shadow[xfer.list][xfer.word]);
        end else if (xfer.target == T_BANK && !pwrite) begin
          expected_data = bank_expected(xfer.table_id, xfer.word);
        end
        if (silent_bank && xfer.target == T_BANK) begin
          expected_error = 1'b1;
          expected_data  = '0;
        end
      end

      // completion
      complete = in_transfer && psel && penable && pready;
      events = {
        1'b0,
        meas_status.carrier_pulse,
        meas_status.capture_pulse,
        tps_status.frame_pulse,
        vit_status.ber_done,
        outer_status.drop_pulse,
        2'b00
      };
      clear    = '0;
      flush_last = 1'b0;
      if (complete) begin
        int unsigned waits;
        int unsigned accesses;
        waits    = cycle - setup_cycle - 1;
        accesses = bank_accesses() - bank_reads_at_setup;
        in_transfer = 1'b0;
        if (pslverr !== expected_error) begin
          $error("%s %h: PSLVERR %b, expected %b", pwrite ? "write" : "read", paddr, pslverr,
                 expected_error);
          errors++;
        end
        if (!pwrite && prdata !== expected_data) begin
          $error("read %h: %h, expected %h", paddr, prdata, expected_data);
          errors++;
        end
        if (expected_error) error_transfers++;

        // wait states of the specification
        if (silent_bank && expected_bank) begin
          watchdog_transfers++;
          if (waits != 64) begin
            $error("silent bank: %0d wait states, expected 64", waits);
            errors++;
          end
        end else if (expected_bank && !expected_error && !(pwrite && pstrb == 4'h0)) begin
          int unsigned cycles;
          cycles = (pwrite && pstrb != 4'hF) ? 2 : 1;
          bank_transfers++;
          if (cycles == 2) rmw_transfers++;
          if (waits < cycles || waits > 17 * cycles || accesses != cycles) begin
            $error("bank %s %h: %0d wait states, %0d bank cycles", pwrite ? "write" : "read",
                   paddr, waits, accesses);
            errors++;
          end
        end else if (waits != 0 || accesses != 0) begin
          $error("%h: %0d wait states, %0d bank cycles, expected none", paddr, waits, accesses);
          errors++;
        end

        // write effects
        if (pwrite && !expected_error && !(silent_bank && expected_bank)) begin
          unique case (xfer.target)
            T_REG: begin
              int index;
              index = xfer.reg_index;
              if (REG_OFFSET[index] == IRQ_STATUS) begin
                if (pstrb[0]) clear = pwdata[7:0];
              end
              merged = (shadow[index] & ~lane_mask(pstrb)) | (pwdata & lane_mask(pstrb));
              shadow[index] = (shadow[index] & ~REG_RW_MASK[index]) | (merged & REG_RW_MASK[index]);
              if (REG_OFFSET[index] == MEAS_CMD && pstrb[0]) begin
                arm_last     = pwdata[MEAS_CMD_CARRIER_ARM_SHIFT];
                capture_last = pwdata[MEAS_CMD_CAPTURE_START_SHIFT];
              end
              if (REG_OFFSET[index] == CTRL && pstrb[0]) begin
                bit soft_reset;
                bit enable;
                soft_reset = shadow[index][CTRL_SOFT_RESET_SHIFT];
                enable = shadow[index][CTRL_ACQ_ENABLE_SHIFT];
                flush_last  = pwdata[CTRL_RETUNE_SHIFT] ||
                              (!enable && model_state != LOCK_STATE_IDLE);
                if (soft_reset || !enable) begin
                  model_state = LOCK_STATE_IDLE;
                end else if (pwdata[CTRL_RETUNE_SHIFT] && model_state != LOCK_STATE_IDLE) begin
                  model_state  = LOCK_STATE_CP_SEARCH;
                  search_entry = 1'b1;
                end else begin
                  model_state = LOCK_STATE_AGC;
                end
              end
            end
            T_POS: begin
              merged = (32'(pos_shadow[xfer.list][xfer.word]) & ~lane_mask(pstrb)) |
                  (pwdata & lane_mask(pstrb));
              pos_shadow[xfer.list][xfer.word] = merged[12:0];
            end
            T_BANK: begin
              if (pstrb != 4'h0) begin
                merged = (bank_expected(xfer.table_id, xfer.word) & ~lane_mask(pstrb)) |
                    (pwdata & lane_mask(pstrb));
                bank_shadow[bank_key(xfer.table_id, xfer.word)] = merged;
              end
            end
            default: ;
          endcase
        end
      end

      // an event in the clearing cycle wins
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (events[bit_index] && clear[bit_index]) collisions[bit_index]++;
      end
      irq_raw = (irq_raw & ~clear) | events;
    end
  end

  // ---------------------------------------------------------------------------
  // Status and read port stimulus
  // ---------------------------------------------------------------------------
  bit status_random = 1'b0;
  bit event_random = 1'b0;

  initial begin
    fe_status    = '0;
    acq_status   = '0;
    fft_status   = '0;
    chest_status = '0;
    sdm_status   = '0;
    vit_status   = '0;
    outer_status = '0;
    tps_status   = '0;
    trk_status   = '0;
    meas_status  = '0;
    fe_status.agc_gain = 12'h800;
    for (int port = 0; port < POS_PORTS; port++) pos_req[port] = '0;
    forever begin
      @(negedge clk);
      for (int port = 0; port < POS_PORTS; port++) begin
        pos_req[port].mode  = mode_e'($urandom_range(1, 0));
        pos_req[port].list  = pos_list_e'($urandom_range(1, 0));
        pos_req[port].index = 8'($urandom_range(180, 0));
      end
      vit_status.ber_done     = event_random && ($urandom_range(40, 0) == 0);
      outer_status.drop_pulse = event_random && ($urandom_range(40, 0) == 0);
      tps_status.frame_pulse = event_random && ($urandom_range(40, 0) == 0);
      meas_status.capture_pulse = event_random && ($urandom_range(40, 0) == 0);
      meas_status.carrier_pulse = event_random && ($urandom_range(40, 0) == 0);
      if (status_random && $urandom_range(3, 0) == 0) begin
        fe_status.agc_gain           = 12'($urandom);
        fe_status.adc_power          = 12'($urandom);
        fe_status.clip_count         = $urandom;
        acq_status.found             = 1'($urandom);
        acq_status.mode              = mode_e'($urandom_range(1, 0));
        acq_status.guard             = guard_e'($urandom_range(3, 0));
        acq_status.int_done          = 1'($urandom);
        acq_status.int_offset        = 5'($urandom);
        acq_status.int_fail          = 1'($urandom);
        fft_status                   = {$urandom, $urandom};
        chest_status                 = 3'($urandom);
        sdm_status                   = $urandom;
        vit_status.ber_errors        = $urandom;
        vit_status.ber_bits          = $urandom;
        outer_status.sync            = 1'($urandom);
        outer_status.packet_count    = $urandom;
        outer_status.corrected_bytes = $urandom;
        outer_status.corrected_bits  = $urandom;
        outer_status.uncorrectable   = $urandom;
        outer_status.drop_count      = $urandom;
        tps_status.frame_sync        = 1'($urandom);
        tps_status.superframe_sync   = 1'($urandom);
        tps_status.frame_number      = 2'($urandom);
        tps_status.phase_mismatch    = 1'($urandom);
        tps_status.bits              = {$urandom, $urandom, $urandom};
        tps_status.frame_count       = $urandom;
        trk_status.car_lock          = 1'($urandom);
        trk_status.sam_lock          = 1'($urandom);
        trk_status.tim_lock          = 1'($urandom);
        trk_status.car_error         = $urandom;
        trk_status.car_integ         = $urandom;
        trk_status.sam_error         = $urandom;
        trk_status.sam_integ         = $urandom;
        trk_status.tim_error         = $urandom;
        trk_status.tim_integ         = $urandom;
        trk_status.win_shift         = 13'($urandom);
        trk_status.extent            = 28'($urandom);
        trk_status.nco_word          = 24'($urandom);
        trk_status.sfo_word          = 16'($urandom);
        meas_status.symbol_valid     = 1'($urandom);
        meas_status.symbol_db        = 16'($urandom);
        meas_status.average_valid    = 1'($urandom);
        meas_status.average_db       = 16'($urandom);
        meas_status.signal_sum       = $urandom;
        meas_status.error_sum        = $urandom;
        meas_status.noise_var        = $urandom;
        meas_status.carrier_busy     = 1'($urandom);
        meas_status.carrier_done     = 1'($urandom);
        meas_status.capture_busy     = 1'($urandom);
      end
      // the lock state machine stays in IDLE unless a test enables it
      if (agc_lock_low) fe_status.agc_lock = 1'b0;
      else if (status_random) fe_status.agc_lock = 1'($urandom);
    end
  end

  // ---------------------------------------------------------------------------
  // Transfer helpers
  // ---------------------------------------------------------------------------
  int unsigned setup_waits;

  task automatic write_check(input logic [17:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input bit expect_error);
    logic error;
    apb.write(addr, data, strb, error);
    if (error !== expect_error) begin
      $error("write %h = %h strobes %b: error %b, expected %b", addr, data, strb, error,
             expect_error);
      errors++;
    end
  endtask

  task automatic read_all();
    logic [31:0] data;
    logic        error;
    for (int index = 0; index < REG_COUNT; index++) begin
      apb.read(18'(REG_OFFSET[index]), data, error);
    end
  endtask

  // random address over every target, with out-of-range and unmapped ones
  function automatic logic [17:0] random_address();
    int unsigned choice;
    choice = $urandom_range(99, 0);
    if (choice < 45)
      return 18'(REG_OFFSET[$urandom_range(REG_COUNT-1, 0)]) | 18'($urandom_range(3, 0));
    if (choice < 50) return 18'($urandom_range(32'hFFF, 0));
    if (choice < 65)
      return 18'(TABLE_CP_2K_BASE + $urandom_range(3, 0) * 32'h400 + 4 * $urandom_range(200, 0));
    if (choice < 72) return 18'(TABLE_PERM_QPSK_BASE + 4 * $urandom_range(1100, 0));
    if (choice < 79) return 18'(TABLE_HQ_2K_BASE + 4 * $urandom_range(1600, 0));
    if (choice < 86) return 18'(TABLE_HQ_8K_BASE + 4 * $urandom_range(6100, 0));
    if (choice < 91) return 18'(TABLE_INTERP_BASE + 4 * $urandom_range(4200, 0));
    if (choice < 94) return 18'(TABLE_CARRIER_MER_BASE + 4 * $urandom_range(8191, 0));
    if (choice < 97) return 18'(TABLE_CAPTURE_BASE + 4 * $urandom_range(8191, 0));
    return 18'($urandom);
  endfunction

  function automatic logic [31:0] random_data(input logic [17:0] addr);
    decode_t target;
    logic [31:0] data;
    target = decode(addr);
    data   = $urandom;
    // keep acquisition disabled, and make illegal values occasional
    if (target.target == T_REG && REG_OFFSET[target.reg_index] == CTRL) begin
      data[CTRL_ACQ_ENABLE_SHIFT] = 1'b0;
      data[CTRL_SOFT_RESET_SHIFT] = ($urandom_range(3, 0) == 0);
    end else if (target.target == T_REG && $urandom_range(3, 0) != 0) begin
      unique case (REG_OFFSET[target.reg_index])
        TX_CFG: begin
          data[13:12] = 2'($urandom_range(2, 0));
          data[18:16] = 3'($urandom_range(4, 0));
        end
        TPS_CFG: begin
          data[22:16] = 7'($urandom_range(66, 1));
          data[11:8]  = 4'($urandom_range(15, 1));
          data[3:0]   = 4'($urandom_range(15, 1));
        end
        CAR_LOCK, SAM_LOCK, TIM_LOCK: data[23:16] = 8'($urandom_range(255, 1));
        TIM_CFG: data[11:8] = 4'($urandom_range(15, 1));
        ACQ_CFG: data[7:0] = 8'($urandom_range(255, 171));
        TIM_GAIN: begin
          data[19:16] = 4'($urandom_range(15, 1));
          data[3:0]   = 4'($urandom_range(15, 1));
        end
        MER_CFG: begin
          data[11:8] = 4'($urandom_range(10, 0));
          data[3:0]  = 4'($urandom_range(8, 0));
        end
        CAPTURE_CFG: begin
          data[15:8] = 8'($urandom_range(255, 1));
          data[1:0]  = 2'($urandom_range(2, 0));
        end
        default: ;
      endcase
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] data;
    logic        error;
    logic [31:0] seed_regs [3];
    logic [31:0] seed_masks[3];
    seed_regs = '{CHEST_CFG, ED_SEED, TPS_SYNC};
    seed_masks = '{CHEST_CFG_PILOT_SEED_MASK, ED_SEED_ED_SEED_MASK, TPS_SYNC_TPS_SYNC_WORD_MASK};

    rst_n = 1'b0;
    agc_lock_low = 1'b1;
    repeat (4) @(negedge clk);

    // access in the first cycle after reset
    apb.idle_max = 0;
    fork
      apb.transfer(1'b0, 18'(ID), '0, '0, data, error, setup_waits);
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    fork
      apb.transfer(1'b0, 18'(ID), '0, '0, data, error, setup_waits);
      begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    apb.idle_max = 2;

    // reset values
    read_all();

    // one-cycle reset after loading a seed or the sync word, with an access
    // in the first cycle after it
    foreach (seed_regs[which]) begin
      apb.read(18'(seed_regs[which]), data, error);
      data = (data & ~seed_masks[which]) | (32'h0000_5A5A & seed_masks[which]);
      write_check(18'(seed_regs[which]), data, 4'hF, 1'b0);
      apb.idle_max = 0;
      fork
        apb.transfer(1'b0, 18'(seed_regs[which]), '0, '0, data, error, setup_waits);
        begin
          @(negedge clk);
          rst_n = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
      apb.idle_max = 2;
      apb.read(18'(seed_regs[which]), data, error);
      if ((data & seed_masks[which]) != 0 || error) begin
        $error("register %h reads %h after a one-cycle reset, expected a zero seed",
               seed_regs[which], data);
        errors++;
      end
    end

    // every legal field value path and every illegal value
    write_check(18'(TX_CFG), 32'h0000_3000, 4'hF, 1'b1);
    write_check(18'(TX_CFG), 32'h0005_0000, 4'hF, 1'b1);
    write_check(18'(TX_CFG), 32'h0007_0000, 4'h4, 1'b1);
    write_check(18'(TX_CFG), 32'h0007_0000, 4'h3, 1'b0);
    write_check(18'(TX_CFG), 32'h0104_2311, 4'hF, 1'b0);
    write_check(18'(CHEST_CFG), 32'h0000_0000, 4'h3, 1'b1);
    write_check(18'(CHEST_CFG), 32'h0000_0000, 4'h4, 1'b0);
    write_check(18'(CHEST_CFG), 32'h0000_0100, 4'h2, 1'b0);
    write_check(18'(ED_SEED), 32'h0000_0000, 4'hF, 1'b1);
    write_check(18'(ED_SEED), 32'hFFFF_0000, 4'hC, 1'b0);
    write_check(18'(TPS_SYNC), 32'h0000_0000, 4'h1, 1'b1);
    write_check(18'(TPS_SYNC), 32'h0000_0000, 4'hC, 1'b0);
    write_check(18'(TICK_CLOCKS), 32'h0000_0000, 4'hF, 1'b1);
    write_check(18'(TO_AGC), 32'h0000_0000, 4'hF, 1'b1);
    write_check(18'(TO_CP), 32'h0000_0000, 4'h3, 1'b1);
    write_check(18'(TO_INT), 32'h0000_0000, 4'h1, 1'b1);
    write_check(18'(TO_INT), 32'h0000_0000, 4'h2, 1'b0);
    write_check(18'(TO_LOOP), 32'hFFFF_0000, 4'hF, 1'b1);
    write_check(18'(TO_FILL), 32'h0000_0001, 4'hF, 1'b0);
    write_check(18'(TO_SYNC), 32'h0000_0000, 4'h0, 1'b0);
    write_check(18'(CTRL), 32'h0000_0003, 4'h1, 1'b0);
    write_check(18'(CTRL), 32'h0000_0002, 4'h1, 1'b0);
    write_check(18'(CTRL), 32'h0000_0000, 4'h1, 1'b0);
    write_check(18'(ID), 32'hFFFF_FFFF, 4'hF, 1'b0);
    write_check(18'h00FFC, 32'h0, 4'hF, 1'b1);
    write_check(18'h01000, 32'h0, 4'hF, 1'b1);
    write_check(18'(TABLE_CARRIER_MER_BASE), 32'h0, 4'hF, 1'b1);
    write_check(18'(TABLE_CARRIER_MER_BASE + 4 * 100), 32'h0, 4'h0, 1'b1);
    write_check(18'(TABLE_CAPTURE_BASE + 4 * 4095), 32'h0, 4'h3, 1'b1);
    write_check(18'(TABLE_CARRIER_MER_BASE + 4 * TABLE_CARRIER_MER_WORDS), 32'h0, 4'hF, 1'b1);
    write_check(18'(TABLE_CAPTURE_BASE + 4 * TABLE_CAPTURE_WORDS), 32'h0, 4'hF, 1'b1);
    write_check(18'(TPS_CFG), 32'h0017_0200, 4'hF, 1'b1);
    write_check(18'(TPS_CFG), 32'h0017_0002, 4'hF, 1'b1);
    write_check(18'(TPS_CFG), 32'h0000_0202, 4'hF, 1'b1);
    write_check(18'(TPS_CFG), 32'h0043_0202, 4'hF, 1'b1);
    write_check(18'(TPS_CFG), 32'h0042_0202, 4'hF, 1'b0);
    write_check(18'(TPS_CFG), 32'h0001_0F01, 4'hF, 1'b0);
    write_check(18'(CAR_LOCK), 32'h0000_FFFF, 4'hF, 1'b1);
    write_check(18'(SAM_LOCK), 32'h0000_FFFF, 4'h4, 1'b1);
    write_check(18'(TIM_LOCK), 32'h0000_1234, 4'h3, 1'b0);
    write_check(18'(TIM_CFG), 32'h0000_00FF, 4'hF, 1'b1);
    write_check(18'(TIM_CFG), 32'h0000_00FF, 4'h1, 1'b0);
    write_check(18'(ACQ_CFG), 32'h0000_00AA, 4'hF, 1'b1);
    write_check(18'(ACQ_CFG), 32'h0000_0000, 4'h1, 1'b1);
    write_check(18'(ACQ_CFG), 32'h0000_0000, 4'h2, 1'b0);
    write_check(18'(ACQ_CFG), 32'h0314_28AB, 4'hF, 1'b0);
    write_check(18'(TIM_GAIN), 32'h0F02_0F00, 4'hF, 1'b1);
    write_check(18'(TIM_GAIN), 32'h0F00_0F01, 4'hF, 1'b1);
    write_check(18'(TIM_GAIN), 32'h0000_0000, 4'h4, 1'b1);
    write_check(18'(TIM_GAIN), 32'h0F01_0F01, 4'hF, 1'b0);
    write_check(18'(CAR_GAIN), 32'h0200_0200, 4'hF, 1'b0);
    write_check(18'(SAM_GAIN), 32'h0400_0200, 4'hF, 1'b0);
    write_check(18'(MER_CFG), 32'h0000_0B00, 4'hF, 1'b1);
    write_check(18'(MER_CFG), 32'h0000_0009, 4'hF, 1'b1);
    write_check(18'(MER_CFG), 32'h0000_0A08, 4'hF, 1'b0);
    write_check(18'(CAPTURE_CFG), 32'h0000_0001, 4'hF, 1'b1);
    write_check(18'(CAPTURE_CFG), 32'h0000_0103, 4'hF, 1'b1);
    write_check(18'(CAPTURE_CFG), 32'h1FFF_FF02, 4'hF, 1'b0);
    write_check(18'(STAT_CFG), 32'h0000_0000, 4'hF, 1'b1);
    write_check(18'(STAT_CFG), 32'h0000_0100, 4'h2, 1'b0);
    write_check(18'(MEAS_CMD), 32'h0000_0003, 4'hF, 1'b0);
    write_check(18'(MEAS_CMD), 32'h0000_0002, 4'h1, 1'b0);
    write_check(18'(MEAS_CMD), 32'h0000_0001, 4'h2, 1'b0);
    write_check(18'(LOCK_CFG), 32'hFFFF_FFFF, 4'hF, 1'b0);
    write_check(18'(LOCK_CFG), 32'h0000_0000, 4'hF, 1'b0);
    write_check(18'(TABLE_CP_8K_BASE + 4 * TABLE_CP_8K_WORDS), 32'h0, 4'hF, 1'b1);
    write_check(18'(TABLE_HQ_8K_BASE + 4 * TABLE_HQ_8K_WORDS), 32'h0, 4'hF, 1'b1);
    write_check(18'(TABLE_INTERP_BASE + 4 * TABLE_INTERP_WORDS), 32'h0, 4'hF, 1'b1);
    write_check(18'(TABLE_HQ_2K_BASE + 4 * 5), 32'h1234_5678, 4'h5, 1'b0);
    write_check(18'(TABLE_HQ_2K_BASE + 4 * 6), 32'h1234_5678, 4'h0, 1'b0);
    read_all();

    // acquisition enabled: IDLE to AGC, then a clearing flush
    begin
      logic [31:0] state;
      write_check(18'(CTRL), 32'h0000_0004, 4'h1, 1'b0);
      apb.read(18'(LOCK_STATE), state, error);
      if (state !== 32'(LOCK_STATE_AGC)) begin
        $error("LOCK_STATE %h with acquisition enabled", state);
        errors++;
      end
      write_check(18'(CTRL), 32'h0000_0006, 4'h1, 1'b0);
      write_check(18'(CTRL), 32'h0000_0005, 4'h1, 1'b0);
      write_check(18'(CTRL), 32'h0000_0004, 4'h1, 1'b0);
      write_check(18'(CTRL), 32'h0000_0000, 4'h1, 1'b0);
      write_check(18'(CTRL), 32'h0000_0002, 4'h1, 1'b0);
    end

    // random traffic against the shadow model
    status_random = 1'b1;
    event_random  = 1'b1;
    agc_lock_low  = 1'b0;
    for (int transfer = 0; transfer < RANDOM_TRANSFERS; transfer++) begin
      logic [17:0] addr;
      logic [3:0] strb;
      int unsigned waits;
      addr = random_address();
      strb = ($urandom_range(2, 0) == 0) ? 4'($urandom) : 4'hF;
      apb.transfer(1'($urandom), addr, random_data(addr), strb, data, error, waits);
      if (transfer % 1000 == 999) read_all();
    end

    // W1C in the same cycle as a new event
    event_random = 1'b0;
    for (int bit_index = 2; bit_index < 7; bit_index++) begin
      fork
        write_check(18'(IRQ_STATUS), 32'h0000_00FF, 4'h1, 1'b0);
        begin
          @(posedge clk iff (psel && !penable));
          @(negedge clk);
          unique case (bit_index)
            2: outer_status.drop_pulse = 1'b1;
            3: vit_status.ber_done = 1'b1;
            4: tps_status.frame_pulse = 1'b1;
            5: meas_status.capture_pulse = 1'b1;
            default: meas_status.carrier_pulse = 1'b1;
          endcase
          @(negedge clk);
          outer_status.drop_pulse = 1'b0;
          vit_status.ber_done = 1'b0;
          tps_status.frame_pulse = 1'b0;
          meas_status.capture_pulse = 1'b0;
          meas_status.carrier_pulse = 1'b0;
        end
      join
      apb.read(18'(IRQ_RAW), data, error);
      if (data[bit_index] !== 1'b1) begin
        $error("event lost against W1C in the same cycle, bit %0d", bit_index);
        errors++;
      end
    end

    // a bank that never answers ends the transfer with PSLVERR
    $assertoff(0, dut.u_apb.a_bank_bound);
    silent_bank = 1'b1;
    chest_bank.silent = 1'b1;
    apb.read(18'(TABLE_INTERP_BASE + 4 * 7), data, error);
    write_check(18'(TABLE_INTERP_BASE + 4 * 8), 32'h5555_AAAA, 4'hF, 1'b1);
    chest_bank.silent = 1'b0;
    silent_bank = 1'b0;
    repeat (2) @(negedge clk);
    $asserton(0, dut.u_apb.a_bank_bound);
    if (watchdog_transfers != 2) begin
      $error("silent bank transfers %0d", watchdog_transfers);
      errors++;
    end

    // reset in mid-transfer, with the master waiting on a bank
    sdm_bank.delay_max = 15;
    fork
      begin
        logic [31:0] unused_data;
        int unsigned unused_waits;
        apb.transfer(1'b0, 18'(TABLE_HQ_8K_BASE + 4 * 100), '0, '0, unused_data, error,
                     unused_waits);
      end
      begin
        @(posedge clk iff (psel && penable));
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    read_all();

    repeat (4) @(negedge clk);
    if (reset_pready != 0) begin
      $error("PREADY high in %0d reset cycles", reset_pready);
      errors++;
    end
    for (int bit_index = 2; bit_index < 7; bit_index++) begin
      if (collisions[bit_index] == 0) begin
        $error("no W1C collision on bit %0d", bit_index);
        errors++;
      end
    end
    if (search_starts == 0) begin
      $error("no correlator start after a retune");
      errors++;
    end
    if (bank_transfers < 500 || rmw_transfers < 50 || error_transfers < 200 ||
        sdm_bank.errors != 0 || chest_bank.errors != 0 || eqm_bank.errors != 0) begin
      $error("stimulus weak or bank errors: %0d bank, %0d partial, %0d errors, %0d %0d",
             bank_transfers, rmw_transfers, error_transfers, sdm_bank.errors, chest_bank.errors);
      errors++;
    end
    $display("METRIC ctrl_regs transfers=%0d bank=%0d partial=%0d errors=%0d max_wait=%0d",
             apb.transfers, bank_transfers, rmw_transfers, error_transfers, apb.max_wait);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
