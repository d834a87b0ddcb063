// =============================================================================
// cdm_fe.sv : front end, IF samples to complex baseband
// =============================================================================

module cdm_fe
  import cdm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_adc_valid,
    input  logic signed [       ADC_W-1:0] i_adc_data,
    input  bandwidth_e                     i_bandwidth,
    input  logic        [            11:0] i_agc_target,
    input  logic        [             3:0] i_agc_window_log2,
    input  logic        [             3:0] i_agc_gain_shift,
    input  logic        [             7:0] i_agc_lock_band,
    input  logic        [  AGC_GAIN_W-1:0] i_agc_gain_init,
    input  logic                           i_agc_hold,
    input  logic                           i_agc_restart,
    input  logic        [             3:0] i_dc_shift,
    input  logic        [            11:0] i_bb_target,
    input  mode_e                          i_nco_mode,
    input  logic signed [  NCO_WORD_W-1:0] i_nco_word,
    input  logic                           i_nco_update,
    input  logic signed [  SFO_WORD_W-1:0] i_sfo_word,
    input  logic                           i_sfo_update,
    input  logic                           i_window_start,
    input  logic                           i_gain_hold,
    input  logic        [             7:0] i_bb_band,
    input  logic        [             7:0] i_bb_hyst,
    input  logic        [             7:0] i_tuner_band,
    output logic        [  AGC_GAIN_W-1:0] o_agc_gain,
    output logic                           o_agc_update,
    output logic                           o_bb_valid,
    output cplx_t                          o_bb_data,
    output fe_status_t                     o_status,
    output logic                           o_gain_step,
    output logic        [GAIN_RATIO_W-1:0] o_gain_ratio,
    output logic        [GAIN_RATIO_W-1:0] o_gain_inverse,
    output logic                           o_tuner_step,
    output logic                           o_bb_step
);

  logic                       adc_valid;
  logic                       dc_valid;
  logic signed [SAMPLE_W-1:0] dc_data;
  logic                       mix_valid;
  logic                       mix_odd;
  cplx_t                      mix_data;
  logic                       half_valid;
  cplx_t                      half_data;
  logic                       farrow_valid;
  cplx_t                      farrow_data;
  logic                       channel_valid;
  cplx_t                      channel_data;
  logic                       gain_valid;
  cplx_t                      gain_data;
  logic signed [AGC_GAIN_W:0] tuner_delta;
  logic                       tuner_busy;
  logic                       tuner_allow;

  // Samples in reset or flush are dropped here
  assign adc_valid = i_adc_valid && i_rst_n && !i_flush;

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  cdm_fe_dc u_dc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(adc_valid),
      .i_data (i_adc_data),
      .i_shift(i_dc_shift),
      .o_valid(dc_valid),
      .o_data (dc_data)
  );

  cdm_fe_mix u_mix (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(dc_valid),
      .i_data (dc_data),
      .o_valid(mix_valid),
      .o_odd  (mix_odd),
      .o_data (mix_data)
  );

  cdm_fe_halfband u_halfband (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(mix_valid),
      .i_odd  (mix_odd),
      .i_data (mix_data),
      .o_valid(half_valid),
      .o_data (half_data)
  );

  cdm_fe_farrow u_farrow (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (half_valid),
      .i_data      (half_data),
      .i_bandwidth (i_bandwidth),
      .i_sfo_word  (i_sfo_word),
      .i_sfo_update(i_sfo_update),
      .o_valid     (farrow_valid),
      .o_data      (farrow_data)
  );

  cdm_fe_chanfilt u_chanfilt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(farrow_valid),
      .i_data (farrow_data),
      .o_valid(channel_valid),
      .o_data (channel_data)
  );

  cdm_fe_gain u_gain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_valid       (channel_valid),
      .i_data        (channel_data),
      .i_target      (i_bb_target),
      .i_mode        (i_nco_mode),
      .i_window_start(i_window_start),
      .i_hold        (i_gain_hold),
      .i_band        (i_bb_band),
      .i_hyst        (i_bb_hyst),
      .i_tuner_step  (o_tuner_step),
      .i_tuner_delta (tuner_delta),
      .i_tuner_busy  (tuner_busy),
      .o_tuner_allow (tuner_allow),
      .o_bb_step     (o_bb_step),
      .o_valid       (gain_valid),
      .o_data        (gain_data),
      .o_step        (o_gain_step),
      .o_ratio       (o_gain_ratio),
      .o_inverse     (o_gain_inverse)
  );

  cdm_fe_nco u_nco (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (gain_valid),
      .i_data  (gain_data),
      .i_mode  (i_nco_mode),
      .i_word  (i_nco_word),
      .i_update(i_nco_update),
      .o_valid (o_bb_valid),
      .o_data  (o_bb_data)
  );

  // ---------------------------------------------------------------------------
  // Tuner AGC
  // ---------------------------------------------------------------------------
  cdm_fe_agc u_agc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_restart     (i_agc_restart),
      .i_valid       (adc_valid),
      .i_data        (i_adc_data),
      .i_target      (i_agc_target),
      .i_window_log2 (i_agc_window_log2),
      .i_gain_shift  (i_agc_gain_shift),
      .i_lock_band   (i_agc_lock_band),
      .i_gain_init   (i_agc_gain_init),
      .i_hold        (i_agc_hold),
      .i_bb_valid    (o_bb_valid),
      .i_window_start(i_window_start),
      .i_mode        (i_nco_mode),
      .i_gain_hold   (i_gain_hold),
      .i_tuner_band  (i_tuner_band),
      .i_tuner_allow (tuner_allow),
      .o_gain        (o_agc_gain),
      .o_update      (o_agc_update),
      .o_tuner_step  (o_tuner_step),
      .o_tuner_delta (tuner_delta),
      .o_tuner_busy  (tuner_busy),
      .o_status      (o_status)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_bb_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_bb_valid |=> !o_bb_valid [* (BB_SLOT - 1)])
  else $error("cdm_fe: baseband samples closer than BB_SLOT");

  a_adc_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      adc_valid |=> !adc_valid [* (ADC_PERIOD - 1)])
  else $error("cdm_fe: ADC samples closer than ADC_PERIOD");
`endif

endmodule
