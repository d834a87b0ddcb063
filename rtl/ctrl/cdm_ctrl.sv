// =============================================================================
// cdm_ctrl.sv : control unit, registers, tables and lock
// =============================================================================

module cdm_ctrl
  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // configuration and commands
    output cfg_t o_cfg,
    output logic o_flush,
    output logic o_agc_restart,
    output logic o_acq_start,
    output logic o_int_start,
    output logic o_int_search,
    output logic o_lock,
    output logic o_irq,
    output logic o_carrier_arm,
    output logic o_capture_start,
    input  logic i_symbol_tick,

    // gain hold
    output logic       o_gain_hold,
    output logic [7:0] o_bb_band,
    output logic [7:0] o_bb_hyst,
    output logic [7:0] o_tuner_band,
    input  logic       i_gain_step,
    input  logic       i_tuner_step,

    // configuration bus
    output cfg_req_t o_cfg_req,
    input  cfg_rsp_t i_sdm_cfg_rsp,
    input  cfg_rsp_t i_chest_cfg_rsp,
    input  cfg_rsp_t i_eqm_cfg_rsp,

    // position lists
    input  pos_rd_req_t  i_pos_req [POS_PORTS],
    output pos_rd_data_t o_pos_data[POS_PORTS],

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
    input meas_status_t  i_meas_status
);

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  logic      [REG_OFFSET_W-1:0] look_offset;
  logic                         look_write;
  logic      [  APB_DATA_W-1:0] look_wdata;
  logic      [  APB_STRB_W-1:0] look_strb;
  logic      [  APB_DATA_W-1:0] reg_rdata;
  logic                         reg_error;
  list_sel_e                    look_list;
  logic      [ POS_INDEX_W-1:0] look_index;
  logic      [   CARRIER_W-1:0] pos_rdata;
  logic                         reg_wr;
  logic                         pos_wr;
  logic      [REG_OFFSET_W-1:0] wr_offset;
  list_sel_e                    wr_list;
  logic      [ POS_INDEX_W-1:0] wr_index;
  logic      [  APB_DATA_W-1:0] wr_data;
  logic      [  APB_STRB_W-1:0] wr_strb;
  logic      [  APB_DATA_W-1:0] look_rdata;
  logic                         look_error;

  cdm_ctrl_apb u_apb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_pready       (o_pready),
      .o_prdata       (o_prdata),
      .o_pslverr      (o_pslverr),
      .o_look_offset  (look_offset),
      .o_look_write   (look_write),
      .o_look_wdata   (look_wdata),
      .o_look_strb    (look_strb),
      .i_reg_rdata    (look_rdata),
      .i_reg_error    (look_error),
      .o_look_list    (look_list),
      .o_look_index   (look_index),
      .i_pos_rdata    (pos_rdata),
      .o_reg_wr       (reg_wr),
      .o_pos_wr       (pos_wr),
      .o_wr_offset    (wr_offset),
      .o_wr_list      (wr_list),
      .o_wr_index     (wr_index),
      .o_wr_data      (wr_data),
      .o_wr_strb      (wr_strb),
      .o_cfg_req      (o_cfg_req),
      .i_sdm_cfg_rsp  (i_sdm_cfg_rsp),
      .i_chest_cfg_rsp(i_chest_cfg_rsp),
      .i_eqm_cfg_rsp  (i_eqm_cfg_rsp)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic         [TICK_CLOCKS_W-1:0] tick_clocks;
  logic         [    TIMEOUT_W-1:0] timeout          [TIMEOUT_STEPS];
  logic                             soft_reset_nxt;
  logic                             acq_enable_nxt;
  logic                             retune;
  logic         [        IRQ_W-1:0] irq_clear;
  logic                             irq_enable_we;
  logic         [        IRQ_W-1:0] irq_enable_wdata;
  logic         [        IRQ_W-1:0] irq_raw;
  logic         [        IRQ_W-1:0] irq_enable;
  lock_state_e                      lock_state;
  logic                             lock_gained;
  logic                             lock_lost;
  logic         [      COUNT_W-1:0] restart_count;
  stat_counts_t                     stat_counts;
  logic                             stat_done;

  cdm_ctrl_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_look_offset     (look_offset),
      .i_look_write      (look_write),
      .i_look_wdata      (look_wdata),
      .i_look_strb       (look_strb),
      .o_look_rdata      (reg_rdata),
      .o_look_error      (reg_error),
      .i_wr              (reg_wr),
      .i_wr_offset       (wr_offset),
      .i_wr_data         (wr_data),
      .i_wr_strb         (wr_strb),
      .o_cfg             (o_cfg),
      .o_tick_clocks     (tick_clocks),
      .o_timeout         (timeout),
      .o_soft_reset_nxt  (soft_reset_nxt),
      .o_acq_enable_nxt  (acq_enable_nxt),
      .o_retune          (retune),
      .o_carrier_arm     (o_carrier_arm),
      .o_capture_start   (o_capture_start),
      .o_irq_clear       (irq_clear),
      .o_irq_enable_we   (irq_enable_we),
      .o_irq_enable_wdata(irq_enable_wdata),
      .i_irq_raw         (irq_raw),
      .i_irq_enable      (irq_enable),
      .i_lock_state      (lock_state),
      .i_lock            (o_lock),
      .i_restart_count   (restart_count),
      .i_fe_status       (i_fe_status),
      .i_acq_status      (i_acq_status),
      .i_fft_status      (i_fft_status),
      .i_chest_status    (i_chest_status),
      .i_sdm_status      (i_sdm_status),
      .i_vit_status      (i_vit_status),
      .i_outer_status    (i_outer_status),
      .i_tps_status      (i_tps_status),
      .i_trk_status      (i_trk_status),
      .i_meas_status     (i_meas_status),
      .i_stat_counts     (stat_counts)
  );

  // ---------------------------------------------------------------------------
  // Position lists
  // ---------------------------------------------------------------------------
  cdm_ctrl_pos u_pos (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_look_list (look_list),
      .i_look_index(look_index),
      .o_look_rdata(pos_rdata),
      .i_wr        (pos_wr),
      .i_wr_list   (wr_list),
      .i_wr_index  (wr_index),
      .i_wr_data   (wr_data),
      .i_wr_strb   (wr_strb),
      .i_pos_req   (i_pos_req),
      .o_pos_data  (o_pos_data)
  );

  // ---------------------------------------------------------------------------
  // Lock state machine
  // ---------------------------------------------------------------------------
  cdm_ctrl_lock u_lock (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_soft_reset_nxt(soft_reset_nxt),
      .i_acq_enable_nxt(acq_enable_nxt),
      .i_retune        (retune),
      .i_auto_mode     (o_cfg.auto_mode),
      .i_loop_wait     (o_cfg.loop_wait),
      .i_need_frame    (o_cfg.need_frame),
      .i_tick_clocks   (tick_clocks),
      .i_timeout       (timeout),
      .i_symbol_tick   (i_symbol_tick),
      .i_fe_status     (i_fe_status),
      .i_acq_status    (i_acq_status),
      .i_chest_status  (i_chest_status),
      .i_outer_status  (i_outer_status),
      .i_loop_lock     ({i_trk_status.tim_lock, i_trk_status.sam_lock, i_trk_status.car_lock}),
      .i_tim_fit       (i_trk_status.tim_fit),
      .i_reacquiring   (i_trk_status.reacquiring),
      .i_frame_sync    (i_tps_status.frame_sync),
      .i_phase_mismatch(i_tps_status.phase_mismatch),
      .o_flush         (o_flush),
      .o_agc_restart   (o_agc_restart),
      .o_acq_start     (o_acq_start),
      .o_int_start     (o_int_start),
      .o_int_search    (o_int_search),
      .o_lock          (o_lock),
      .o_state         (lock_state),
      .o_lock_gained   (lock_gained),
      .o_lock_lost     (lock_lost),
      .o_restart_count (restart_count)
  );

  // ---------------------------------------------------------------------------
  // Statistics window
  // ---------------------------------------------------------------------------
  cdm_ctrl_stats u_stats (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (o_flush),
      .i_symbol_tick (i_symbol_tick),
      .i_symbols     (o_cfg.stat_symbols),
      .i_vit_status  (i_vit_status),
      .i_outer_status(i_outer_status),
      .o_counts      (stat_counts),
      .o_done        (stat_done)
  );

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  cdm_ctrl_irq u_irq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lock_gained (lock_gained),
      .i_lock_lost   (lock_lost),
      .i_fifo_drop   (i_outer_status.drop_pulse),
      .i_ber_done    (i_vit_status.ber_done),
      .i_tps_frame   (i_tps_status.frame_pulse),
      .i_capture_done(i_meas_status.capture_pulse),
      .i_mer_done    (i_meas_status.carrier_pulse),
      .i_stat_done   (stat_done),
      .i_clear       (irq_clear),
      .i_enable_we   (irq_enable_we),
      .i_enable_wdata(irq_enable_wdata),
      .o_raw         (irq_raw),
      .o_enable      (irq_enable),
      .o_irq         (o_irq)
  );

  logic unused_prot;

  assign unused_prot = ^i_pprot;

  // ---------------------------------------------------------------------------
  // Gain hold registers
  // ---------------------------------------------------------------------------
  logic                  gain_hit;
  logic [APB_DATA_W-1:0] gain_rdata;

  cdm_ctrl_gain u_gain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_look_offset(look_offset),
      .o_look_hit   (gain_hit),
      .o_look_rdata (gain_rdata),
      .i_wr         (reg_wr),
      .i_wr_offset  (wr_offset),
      .i_wr_data    (wr_data),
      .i_wr_strb    (wr_strb),
      .i_lock_state (lock_state),
      .i_gain_step  (i_gain_step),
      .i_tuner_step (i_tuner_step),
      .o_gain_hold  (o_gain_hold),
      .o_bb_band    (o_bb_band),
      .o_bb_hyst    (o_bb_hyst),
      .o_tuner_band (o_tuner_band)
  );

  assign look_rdata = gain_hit ? gain_rdata : reg_rdata;
  assign look_error = gain_hit ? 1'b0 : reg_error;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_outputs_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {o_pready, o_pslverr, o_irq, o_lock, o_flush, o_cfg_req.valid}
    );
  endproperty
  a_outputs_known :
  assert property (p_outputs_known)
  else $error("cdm_ctrl: control output unknown");
`endif

endmodule
