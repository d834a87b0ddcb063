// =============================================================================
// cdm_demod.sv : demodulator channel top level
// =============================================================================

module cdm_demod
  import cdm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADC and tuner
    input  logic                         i_adc_valid,
    input  logic signed [     ADC_W-1:0] i_adc_data,
    output logic        [AGC_GAIN_W-1:0] o_agc_gain,
    output logic                         o_agc_update,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [17:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // status
    output logic o_irq,
    output logic o_lock,

    // transport stream
    output logic       o_ts_tvalid,
    input  logic       i_ts_tready,
    output logic [7:0] o_ts_tdata,
    output logic       o_ts_tlast,
    output logic [1:0] o_ts_tuser
);

  // ---------------------------------------------------------------------------
  // Control nets
  // ---------------------------------------------------------------------------
  // Tracking and measurement fields wait for their units
  // verilator lint_off UNUSEDSIGNAL
  cfg_t                           cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic                           datapath_flush;
  logic                           agc_restart;
  logic                           acq_start;
  logic                           int_start;
  logic                           int_search;
  logic                           symbol_tick;
  cfg_req_t                       cfg_req;
  cfg_rsp_t                       sdm_cfg_rsp;
  cfg_rsp_t                       chest_cfg_rsp;
  cfg_rsp_t                       eqm_cfg_rsp;
  pos_rd_req_t                    pos_req        [POS_PORTS];
  pos_rd_data_t                   pos_data       [POS_PORTS];

  fe_status_t                     fe_status;
  acq_status_t                    acq_status;
  centroid_t                      centroid;
  fft_status_t                    fft_status;
  chest_status_t                  chest_status;
  sdm_status_t                    sdm_status;
  vit_status_t                    vit_status;
  outer_status_t                  outer_status;
  tps_status_t                    tps_status;
  trk_status_t                    trk_status;
  meas_status_t                   meas_status;

  logic                           carrier_arm;
  logic                           capture_start;
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_on UNUSEDSIGNAL


  // ---------------------------------------------------------------------------
  // Unit-boundary streams
  // ---------------------------------------------------------------------------
  logic                           bb_valid;
  cplx_t                          bb_data;
  logic                           win_valid;
  win_beat_t                      win;
  desc_t                          win_desc;
  logic                           bin_valid;
  bin_beat_t                      bin;
  desc_t                          bin_desc;
  logic                           rot_valid;
  cell_beat_t                     rot;
  desc_t                          rot_desc;
  logic                           est_valid;
  est_beat_t                      est;
  desc_t                          est_desc;
  logic                           ir_req_valid;
  ir_req_beat_t                   ir_req;
  desc_t                          ir_req_desc;
  extent_t                        extent;
  logic                           ir_valid;
  ir_beat_t                       ir;
  desc_t                          ir_desc;
  logic                           eq_valid;
  eq_beat_t                       eq;
  desc_t                          eq_desc;
  logic                           pair_valid;
  logic                           pair_ready;
  pair_beat_t                     pair;
  logic                           dec_valid;
  bit_beat_t                      dec;

  logic                           tps_valid;
  tps_beat_t                      tps;
  desc_t                          tps_desc;

  frame_ref_t                     frame_ref;

  // ---------------------------------------------------------------------------
  // Acquisition and tracking handover
  // ---------------------------------------------------------------------------
  logic                           timing_valid;
  logic          [BB_COUNT_W-1:0] timing_count;
  mode_e                          timing_mode;
  guard_e                         timing_guard;
  logic signed   [NCO_WORD_W-1:0] frac_word;
  logic                           int_valid;
  logic signed   [NCO_WORD_W-1:0] int_word;
  mode_e                          nco_mode;
  logic signed   [NCO_WORD_W-1:0] nco_word;
  logic                           nco_update;
  logic signed   [SFO_WORD_W-1:0] sfo_word;
  logic                           sfo_update;

  assign symbol_tick = win_valid && win.first;

  // ---------------------------------------------------------------------------
  // Gain hold
  // ---------------------------------------------------------------------------
  logic                    gain_hold;
  logic [             7:0] bb_band;
  logic [             7:0] bb_hyst;
  logic [             7:0] tuner_band;
  logic                    gain_step;
  logic [GAIN_RATIO_W-1:0] gain_ratio;
  logic [GAIN_RATIO_W-1:0] gain_inverse;
  logic                    tuner_step;
  logic                    bb_step;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  cdm_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_pready       (o_pready),
      .o_prdata       (o_prdata),
      .o_pslverr      (o_pslverr),
      .o_cfg          (cfg),
      .o_flush        (datapath_flush),
      .o_agc_restart  (agc_restart),
      .o_acq_start    (acq_start),
      .o_int_start    (int_start),
      .o_int_search   (int_search),
      .o_lock         (o_lock),
      .o_irq          (o_irq),
      .o_carrier_arm  (carrier_arm),
      .o_capture_start(capture_start),
      .i_symbol_tick  (symbol_tick),
      .o_gain_hold    (gain_hold),
      .o_bb_band      (bb_band),
      .o_bb_hyst      (bb_hyst),
      .o_tuner_band   (tuner_band),
      .i_gain_step    (bb_step),
      .i_tuner_step   (tuner_step),
      .o_cfg_req      (cfg_req),
      .i_sdm_cfg_rsp  (sdm_cfg_rsp),
      .i_chest_cfg_rsp(chest_cfg_rsp),
      .i_eqm_cfg_rsp  (eqm_cfg_rsp),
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
  // Inner receiver
  // ---------------------------------------------------------------------------
  cdm_fe u_fe (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (datapath_flush),
      .i_adc_valid      (i_adc_valid),
      .i_adc_data       (i_adc_data),
      .i_bandwidth      (cfg.bandwidth),
      .i_agc_target     (cfg.agc_target),
      .i_agc_window_log2(cfg.agc_window_log2),
      .i_agc_gain_shift (cfg.agc_gain_shift),
      .i_agc_lock_band  (cfg.agc_lock_band),
      .i_agc_gain_init  (cfg.agc_gain_init),
      .i_agc_hold       (cfg.agc_hold),
      .i_agc_restart    (agc_restart),
      .i_dc_shift       (cfg.dc_shift),
      .i_bb_target      (cfg.bb_target),
      .i_nco_mode       (nco_mode),
      .i_nco_word       (nco_word),
      .i_nco_update     (nco_update),
      .i_sfo_word       (sfo_word),
      .i_sfo_update     (sfo_update),
      .i_window_start   (symbol_tick),
      .i_gain_hold      (gain_hold),
      .i_bb_band        (bb_band),
      .i_bb_hyst        (bb_hyst),
      .i_tuner_band     (tuner_band),
      .o_agc_gain       (o_agc_gain),
      .o_agc_update     (o_agc_update),
      .o_bb_valid       (bb_valid),
      .o_bb_data        (bb_data),
      .o_status         (fe_status),
      .o_gain_step      (gain_step),
      .o_gain_ratio     (gain_ratio),
      .o_gain_inverse   (gain_inverse),
      .o_tuner_step     (tuner_step),
      .o_bb_step        (bb_step)
  );

  cdm_acq u_acq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (datapath_flush),
      .i_bb_valid     (bb_valid),
      .i_bb_data      (bb_data),
      .i_start        (acq_start),
      .i_mode         (cfg.mode),
      .i_guard        (cfg.guard),
      .i_auto_mode    (cfg.auto_mode),
      .i_acq_edge_frac(cfg.acq_edge_frac),
      .i_acq_confirm  (cfg.acq_confirm),
      .i_acq_margin   (cfg.acq_margin),
      .i_acq_avg_log2 (cfg.acq_avg_log2),
      .i_int_ratio    (cfg.int_ratio),
      .i_read_log2    (cfg.tim_read_log2),
      .i_win_shift    (trk_status.win_shift),
      .i_int_start    (int_start),
      .i_bin_valid    (bin_valid),
      .i_bin          (bin),
      .i_bin_desc     (bin_desc),
      .o_timing_valid (timing_valid),
      .o_timing_count (timing_count),
      .o_timing_mode  (timing_mode),
      .o_timing_guard (timing_guard),
      .o_frac_word    (frac_word),
      .o_int_valid    (int_valid),
      .o_int_word     (int_word),
      .o_status       (acq_status),
      .o_centroid     (centroid)
  );

  cdm_trk u_trk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (datapath_flush),
      .i_bb_valid       (bb_valid),
      .i_bb_data        (bb_data),
      .i_timing_valid   (timing_valid),
      .i_timing_count   (timing_count),
      .i_timing_mode    (timing_mode),
      .i_timing_guard   (timing_guard),
      .i_frac_word      (frac_word),
      .i_int_valid      (int_valid),
      .i_int_word       (int_word),
      .i_constellation  (cfg.constellation),
      .i_rate           (cfg.rate),
      .i_bin_valid      (bin_valid),
      .i_bin            (bin),
      .i_bin_desc       (bin_desc),
      .i_ir_valid       (ir_valid),
      .i_ir             (ir),
      .i_ir_desc        (ir_desc),
      .i_car_cfg        (cfg.car_cfg),
      .i_sam_cfg        (cfg.sam_cfg),
      .i_tim_cfg        (cfg.tim_cfg),
      .i_car_det        (cfg.car_det),
      .i_sam_det        (cfg.sam_det),
      .i_dop_avg_log2   (cfg.doppler_avg_log2),
      .i_tim_level      (cfg.tim_level),
      .i_tim_hold       (cfg.tim_hold),
      .i_tim_forget     (cfg.tim_forget),
      .i_tim_read_log2  (cfg.tim_read_log2),
      .i_tim_read_margin(cfg.tim_read_margin),
      .i_centroid       (centroid),
      .i_tim_max_step   (cfg.tim_max_step),
      .i_gain_step      (gain_step),
      .i_gain_ratio     (gain_ratio),
      .i_gain_inverse   (gain_inverse),
      .o_win_valid      (win_valid),
      .o_win            (win),
      .o_win_desc       (win_desc),
      .o_cell_valid     (rot_valid),
      .o_cell           (rot),
      .o_cell_desc      (rot_desc),
      .o_nco_mode       (nco_mode),
      .o_nco_word       (nco_word),
      .o_nco_update     (nco_update),
      .o_sfo_word       (sfo_word),
      .o_sfo_update     (sfo_update),
      .o_extent         (extent),
      .o_status         (trk_status)
  );

  cdm_fft u_fft (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (datapath_flush),
      .i_win_valid   (win_valid),
      .i_win         (win),
      .i_win_desc    (win_desc),
      .i_int_search  (int_search),
      .o_pos_req     (pos_req[POS_PORT_FFT]),
      .i_pos_data    (pos_data[POS_PORT_FFT]),
      .i_ir_req_valid(ir_req_valid),
      .i_ir_req      (ir_req),
      .i_ir_req_desc (ir_req_desc),
      .o_bin_valid   (bin_valid),
      .o_bin         (bin),
      .o_bin_desc    (bin_desc),
      .o_ir_valid    (ir_valid),
      .o_ir          (ir),
      .o_ir_desc     (ir_desc),
      .o_status      (fft_status)
  );

  cdm_chest u_chest (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (datapath_flush),
      .i_cell_valid  (rot_valid),
      .i_cell        (rot),
      .i_cell_desc   (rot_desc),
      .i_pilot_seed  (cfg.pilot_seed),
      .i_interp_set  (cfg.interp_set),
      .i_interp_force(cfg.interp_force),
      .i_interp_thr0 (cfg.interp_thr0),
      .i_interp_thr1 (cfg.interp_thr1),
      .i_interp_thr2 (cfg.interp_thr2),
      .i_extent      (extent),
      .i_phase_run   (cfg.phase_run),
      .i_cfg_req     (cfg_req),
      .o_cfg_rsp     (chest_cfg_rsp),
      .o_pos_cp_req  (pos_req[POS_PORT_CHEST_CP]),
      .i_pos_cp_data (pos_data[POS_PORT_CHEST_CP]),
      .o_pos_tps_req (pos_req[POS_PORT_CHEST_TPS]),
      .i_pos_tps_data(pos_data[POS_PORT_CHEST_TPS]),
      .o_est_valid   (est_valid),
      .o_est         (est),
      .o_est_desc    (est_desc),
      .o_ir_req_valid(ir_req_valid),
      .o_ir_req      (ir_req),
      .o_ir_req_desc (ir_req_desc),
      .o_status      (chest_status)
  );

  cdm_eqm u_eqm (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_flush                (datapath_flush),
      .i_est_valid            (est_valid),
      .i_est                  (est),
      .i_est_desc             (est_desc),
      .i_ir_valid             (ir_valid),
      .i_ir                   (ir),
      .i_ir_desc              (ir_desc),
      .i_frame_ref            (frame_ref),
      .i_mer_avg_log2         (cfg.mer_avg_log2),
      .i_mer_carrier_log2     (cfg.mer_carrier_log2),
      .i_mer_decision_corr    (cfg.mer_decision_corr),
      .i_mer_corr_qpsk        (cfg.mer_corr_qpsk),
      .i_mer_corr_16qam       (cfg.mer_corr_16qam),
      .i_mer_corr_64qam       (cfg.mer_corr_64qam),
      .i_est_noise_db         (cfg.est_noise_db),
      .i_est_noise_scale      (cfg.est_noise_scale),
      .i_carrier_arm          (carrier_arm),
      .i_capture_start        (capture_start),
      .i_capture_kind         (cfg.capture_kind),
      .i_capture_stride       (cfg.capture_stride),
      .i_capture_start_carrier(cfg.capture_start_carrier),
      .i_cfg_req              (cfg_req),
      .o_cfg_rsp              (eqm_cfg_rsp),
      .o_eq_valid             (eq_valid),
      .o_eq                   (eq),
      .o_eq_desc              (eq_desc),
      .o_tps_valid            (tps_valid),
      .o_tps                  (tps),
      .o_tps_desc             (tps_desc),
      .o_status               (meas_status)
  );

  cdm_tps u_tps (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (datapath_flush),
      .i_tps_valid        (tps_valid),
      .i_tps              (tps),
      .i_tps_desc         (tps_desc),
      .i_tps_sync_word    (cfg.tps_sync_word),
      .i_tps_confirm      (cfg.tps_confirm),
      .i_tps_miss         (cfg.tps_miss),
      .i_tps_frame_num_pos(cfg.tps_frame_num_pos),
      .i_phase_run        (cfg.phase_run),
      .o_frame_ref        (frame_ref),
      .o_status           (tps_status)
  );

  // ---------------------------------------------------------------------------
  // Outer receiver
  // ---------------------------------------------------------------------------
  cdm_sdm u_sdm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (datapath_flush),
      .i_eq_valid  (eq_valid),
      .i_eq        (eq),
      .i_eq_desc   (eq_desc),
      .i_cfg_req   (cfg_req),
      .o_cfg_rsp   (sdm_cfg_rsp),
      .o_pair_valid(pair_valid),
      .i_pair_ready(pair_ready),
      .o_pair      (pair),
      .o_status    (sdm_status)
  );

  cdm_vit u_vit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (datapath_flush),
      .i_pair_valid     (pair_valid),
      .o_pair_ready     (pair_ready),
      .i_pair           (pair),
      .i_ber_window_log2(cfg.ber_window_log2),
      .o_bit_valid      (dec_valid),
      .o_bit            (dec),
      .o_status         (vit_status)
  );

  cdm_outer u_outer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (datapath_flush),
      .i_bit_valid   (dec_valid),
      .i_bit         (dec),
      .i_sync_confirm(cfg.sync_confirm),
      .i_sync_other  (cfg.sync_other),
      .i_sync_hold   (cfg.sync_hold),
      .i_ed_seed     (cfg.ed_seed),
      .o_ts_tvalid   (o_ts_tvalid),
      .i_ts_tready   (i_ts_tready),
      .o_ts_tdata    (o_ts_tdata),
      .o_ts_tlast    (o_ts_tlast),
      .o_ts_tuser    (o_ts_tuser),
      .o_status      (outer_status)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_ts_hold;
    @(posedge i_clk) disable iff (!i_rst_n) o_ts_tvalid && !i_ts_tready |=> o_ts_tvalid && $stable(
        o_ts_tdata
    ) && $stable(
        o_ts_tlast
    ) && $stable(
        o_ts_tuser
    );
  endproperty
  a_ts_hold :
  assert property (p_ts_hold)
  else $error("cdm_demod: transport stream changed while stalled");

  property p_pair_hold;
    @(posedge i_clk) disable iff (!i_rst_n || datapath_flush)
      pair_valid && !pair_ready |=> pair_valid && $stable(
        pair
    );
  endproperty
  a_pair_hold :
  assert property (p_pair_hold)
  else $error("cdm_demod: pair stream changed while stalled");

  // no port completes a transfer in any cycle of reset
  property p_no_transfer_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_ts_tvalid && !o_pready;
  endproperty
  a_no_transfer_in_reset :
  assert property (p_no_transfer_in_reset)
  else $error("cdm_demod: transfer offered during reset");

  property p_no_baseband_after_reset;
    @(posedge i_clk) !i_rst_n |=> !bb_valid;
  endproperty
  a_no_baseband_after_reset :
  assert property (p_no_baseband_after_reset)
  else $error("cdm_demod: baseband sample after a reset clock");
`endif

endmodule
