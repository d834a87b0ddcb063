// =============================================================================
// cdm_top_tests.sv : registry of the top-level tests
// =============================================================================

package cdm_top_tests_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_tx_pkg::*;
  import cdm_chan_pkg::*;
  import cdm_fw_pkg::*;
  import cdm_ts_pkg::*;
  import cdm_mon_pkg::*;
  import cdm_cover_pkg::*;
  import cdm_env_pkg::*;
  import cdm_feature_pkg::*;
  import cdm_lock_pkg::*;

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "cdm_hold_test.svh"
  `include "tb_bad_tables/test.svh"
  `include "tb_checkers/test.svh"
  `include "tb_lock_invariant/test.svh"
  `include "tx_model_loopback/test.svh"
  `include "top_2k_qpsk/test.svh"
  `include "top_2k_qpsk_awgn/test.svh"
  `include "top_2k_qpsk_echo/test.svh"
  `include "top_2k_hard_reset/test.svh"
  `include "top_2k_soft_reset/test.svh"
  `include "top_2k_tps/test.svh"
  `include "top_8k_tps/test.svh"
  `include "top_2k_mer/test.svh"
  `include "top_2k_64qam_echo/test.svh"
  `include "top_2k_budget_echo/test.svh"
  `include "top_2k_budget_flat/test.svh"
  `include "top_2k_chest_noise/test.svh"
  `include "top_2k_budget_held/test.svh"
  `include "top_8k_budget_held/test.svh"
  `include "top_8k_64qam_echo/test.svh"
  `include "top_8k_tps_echo/test.svh"
  `include "top_2k_fade/test.svh"
  `include "top_2k_signal_loss/test.svh"
  `include "top_2k_tps_acq/test.svh"
  `include "top_2k_acq_p84/test.svh"
  `include "top_2k_acq_m84/test.svh"
  `include "top_2k_acq_p05/test.svh"
  `include "top_2k_acq_m75/test.svh"
  `include "top_2k_acq_p84_1_32/test.svh"
  `include "top_2k_acq_m84_1_4/test.svh"
  `include "top_2k_acq_p05_1_32/test.svh"
  `include "top_2k_acq_m75_1_4/test.svh"
  `include "top_2k_drift/test.svh"
  `include "top_8k_ppm_p100/test.svh"
  `include "top_8k_ppm_m100/test.svh"
  `include "top_2k_echo_guard/test.svh"
  `include "top_2k_r1/test.svh"
  `include "top_2k_phase_noise/test.svh"
  `include "top_5mhz_carrier_mer/test.svh"
  `include "top_2k_auto_mode/test.svh"
  `include "top_2k_stats/test.svh"
  `include "top_2k_mer_16qam/test.svh"
  `include "top_2k_mer_qpsk/test.svh"
  `include "top_8k_mer/test.svh"
  `include "top_2k_retune/test.svh"
  `include "top_2k_capture/test.svh"
  `include "top_2k_guard_1_8/test.svh"
  `include "top_2k_guard_1_16/test.svh"
  `include "top_2k_guard_1_32/test.svh"
  `include "top_8k_guard_1_4/test.svh"
  `include "top_8k_guard_1_8/test.svh"
  `include "top_8k_guard_1_16/test.svh"
  `include "top_8k_guard_1_32/test.svh"
  `include "top_2k_16qam_2_3/test.svh"
  `include "top_2k_64qam_3_4/test.svh"
  `include "top_2k_16qam_5_6/test.svh"
  `include "top_2k_64qam_7_8/test.svh"
  `include "top_2k_5mhz/test.svh"
  `include "top_2k_6mhz/test.svh"
  `include "top_2k_7mhz/test.svh"
  `include "top_2k_agc_step/test.svh"
  `include "top_2k_lock_wait/test.svh"
  `include "top_2k_fifo_overflow/test.svh"
  `include "top_2k_reset_apb/test.svh"
  `include "top_random/test.svh"
  `include "top_2k_window_lower/test.svh"
  `include "top_2k_flush_status/test.svh"
  `include "top_2k_carrier_length/test.svh"
  `include "top_2k_stats_retune/test.svh"
  `include "top_2k_cover_carrier/test.svh"
  `include "top_2k_frame_timeout/test.svh"
  `include "top_8k_carrier_step/test.svh"
  `include "top_2k_relock_timeout/test.svh"
  `include "top_2k_need_frame/test.svh"
  `include "top_2k_sensitivity/test.svh"
  `include "tb_channel/test.svh"
  `include "top_2k_lorentz_2hz/test.svh"
  `include "top_8k_lorentz_2hz/test.svh"
  `include "cdm_doppler_test.svh"
  `include "top_2k_rayleigh_100/test.svh"
  `include "top_2k_rayleigh_nyquist/test.svh"
  `include "top_2k_doppler_180/test.svh"
  `include "top_8k_doppler_45/test.svh"
  `include "tb_lock_invariant_det/test.svh"
  `include "top_2k_doppler_readout_0/test.svh"
  `include "top_2k_doppler_readout_45/test.svh"
  `include "top_2k_doppler_readout_100/test.svh"
  `include "top_2k_doppler_readout_180/test.svh"
  `include "top_8k_doppler_readout/test.svh"
  `include "top_2k_doppler_static/test.svh"
  `include "top_2k_rayleigh_30_hold/test.svh"
  `include "top_8k_rayleigh_10_hold/test.svh"
  `include "top_2k_detector_moderate/test.svh"
  `include "top_2k_detector_fast/test.svh"
  `include "top_2k_sfn_first_fade/test.svh"
  `include "cdm_switch_test.svh"
  `include "top_2k_sfn_on/test.svh"
  `include "top_8k_sfn_on/test.svh"
  `include "top_2k_sfn_off/test.svh"
  `include "top_2k_echo_ng_on/test.svh"
  `include "top_8k_echo_ng_on/test.svh"
  `include "top_2k_pre_echo_on/test.svh"
  `include "top_2k_symbol_removed/test.svh"
  `include "top_8k_symbol_removed/test.svh"
  `include "top_2k_flat_fade/test.svh"
  `include "top_2k_weak_echo_on/test.svh"
  `include "top_2k_reading_250_m6/test.svh"
  `include "top_2k_reading_250_0/test.svh"
  `include "top_2k_reading_250_p6/test.svh"
  `include "top_2k_reading_461_m6/test.svh"
  `include "top_2k_reading_461_0/test.svh"
  `include "top_2k_reading_461_p6/test.svh"
  `include "top_2k_reading_512_m6/test.svh"
  `include "top_2k_reading_512_0/test.svh"
  `include "top_2k_reading_512_p6/test.svh"
  `include "top_2k_reading_three/test.svh"
  `include "top_8k_tuner_p100/test.svh"
  `include "top_8k_tuner_m100/test.svh"
  `include "cdm_true_mer_test.svh"
  `include "top_2k_true_mer/test.svh"
  `include "top_8k_true_mer/test.svh"
  `include "top_2k_true_mer_echo/test.svh"
  `include "top_8k_true_mer_echo/test.svh"
  `include "top_2k_true_mer_16qam/test.svh"
  `include "top_2k_true_mer_qpsk/test.svh"
  `include "top_2k_true_carrier_mer/test.svh"
  `include "cdm_echo_acq_test.svh"
  `include "top_2k_acq_echo_050/test.svh"
  `include "top_2k_acq_echo_060/test.svh"
  `include "top_2k_acq_echo_070/test.svh"
  `include "top_2k_acq_echo_080/test.svh"
  `include "top_2k_acq_echo_090/test.svh"
  `include "top_2k_acq_echo_095/test.svh"
  `include "top_2k_acq_echo_460/test.svh"
  `include "top_8k_acq_echo_050/test.svh"
  `include "top_8k_acq_echo_060/test.svh"
  `include "top_8k_acq_echo_070/test.svh"
  `include "top_8k_acq_echo_080/test.svh"
  `include "top_8k_acq_echo_090/test.svh"
  `include "top_8k_acq_echo_095/test.svh"
  `include "top_2k_gain_static/test.svh"
  `include "top_8k_gain_static_echo/test.svh"
  `include "top_2k_64qam_echo_floor/test.svh"
  `include "top_8k_64qam_echo_floor/test.svh"
  `include "top_8k_budget_held_floor/test.svh"
  `include "top_2k_true_mer_echo6/test.svh"
  `include "top_8k_ir_drops/test.svh"
  `include "top_2k_signal_loss_64qam/test.svh"
  `include "top_2k_agc_top_range/test.svh"
  `include "top_2k_reset_one_cycle/test.svh"
  `include "cdm_echo_start_test.svh"
  `include "top_2k_acq_echo_461_start/test.svh"
  `include "top_8k_acq_echo_1843_start_a/test.svh"
  `include "top_8k_acq_echo_1843_start_b/test.svh"
  `include "top_2k_nyquist_then_static/test.svh"
  `include "top_2k_rayleigh_99_moderate/test.svh"
  `include "top_2k_image_lock_mer/test.svh"
  `include "top_2k_image_lock_mer_b/test.svh"
  `include "top_2k_lock_mer_start_246/test.svh"
  `include "top_2k_rayleigh_28_fixed/test.svh"
  `include "top_8k_image_lock_mer/test.svh"

  // ---------------------------------------------------------------------------
  // Registry
  // ---------------------------------------------------------------------------
  // Each entry adds its name to the list and builds the test when asked for it
`define CDM_TOP_TEST(NAME) \
    names.push_back(`"NAME`"); \
    if (name == `"NAME`") begin \
      NAME test = new(); \
      return test; \
    end

  function automatic cdm_top_test create(string name, ref string names[$]);
    `CDM_TOP_TEST(tb_bad_tables)
    `CDM_TOP_TEST(tb_checkers)
    `CDM_TOP_TEST(tb_lock_invariant)
    `CDM_TOP_TEST(tx_model_loopback)
    `CDM_TOP_TEST(top_2k_qpsk)
    `CDM_TOP_TEST(top_2k_qpsk_awgn)
    `CDM_TOP_TEST(top_2k_qpsk_echo)
    `CDM_TOP_TEST(top_2k_hard_reset)
    `CDM_TOP_TEST(top_2k_soft_reset)
    `CDM_TOP_TEST(top_2k_tps)
    `CDM_TOP_TEST(top_8k_tps)
    `CDM_TOP_TEST(top_2k_mer)
    `CDM_TOP_TEST(top_2k_64qam_echo)
    `CDM_TOP_TEST(top_2k_budget_echo)
    `CDM_TOP_TEST(top_2k_budget_flat)
    `CDM_TOP_TEST(top_2k_chest_noise)
    `CDM_TOP_TEST(top_2k_budget_held)
    `CDM_TOP_TEST(top_8k_budget_held)
    `CDM_TOP_TEST(top_8k_64qam_echo)
    `CDM_TOP_TEST(top_8k_tps_echo)
    `CDM_TOP_TEST(top_2k_fade)
    `CDM_TOP_TEST(top_2k_signal_loss)
    `CDM_TOP_TEST(top_2k_tps_acq)
    `CDM_TOP_TEST(top_2k_acq_p84)
    `CDM_TOP_TEST(top_2k_acq_m84)
    `CDM_TOP_TEST(top_2k_acq_p05)
    `CDM_TOP_TEST(top_2k_acq_m75)
    `CDM_TOP_TEST(top_2k_acq_p84_1_32)
    `CDM_TOP_TEST(top_2k_acq_m84_1_4)
    `CDM_TOP_TEST(top_2k_acq_p05_1_32)
    `CDM_TOP_TEST(top_2k_acq_m75_1_4)
    `CDM_TOP_TEST(top_2k_drift)
    `CDM_TOP_TEST(top_8k_ppm_p100)
    `CDM_TOP_TEST(top_8k_ppm_m100)
    `CDM_TOP_TEST(top_2k_echo_guard)
    `CDM_TOP_TEST(top_2k_r1)
    `CDM_TOP_TEST(top_2k_rayleigh_100)
    `CDM_TOP_TEST(top_2k_rayleigh_nyquist)
    `CDM_TOP_TEST(top_2k_phase_noise)
    `CDM_TOP_TEST(top_5mhz_carrier_mer)
    `CDM_TOP_TEST(top_2k_auto_mode)
    `CDM_TOP_TEST(top_2k_stats)
    `CDM_TOP_TEST(top_2k_mer_16qam)
    `CDM_TOP_TEST(top_2k_mer_qpsk)
    `CDM_TOP_TEST(top_8k_mer)
    `CDM_TOP_TEST(top_2k_retune)
    `CDM_TOP_TEST(top_2k_capture)
    `CDM_TOP_TEST(top_2k_guard_1_8)
    `CDM_TOP_TEST(top_2k_guard_1_16)
    `CDM_TOP_TEST(top_2k_guard_1_32)
    `CDM_TOP_TEST(top_8k_guard_1_4)
    `CDM_TOP_TEST(top_8k_guard_1_8)
    `CDM_TOP_TEST(top_8k_guard_1_16)
    `CDM_TOP_TEST(top_8k_guard_1_32)
    `CDM_TOP_TEST(top_2k_16qam_2_3)
    `CDM_TOP_TEST(top_2k_64qam_3_4)
    `CDM_TOP_TEST(top_2k_16qam_5_6)
    `CDM_TOP_TEST(top_2k_64qam_7_8)
    `CDM_TOP_TEST(top_2k_5mhz)
    `CDM_TOP_TEST(top_2k_6mhz)
    `CDM_TOP_TEST(top_2k_7mhz)
    `CDM_TOP_TEST(top_2k_agc_step)
    `CDM_TOP_TEST(top_2k_lock_wait)
    `CDM_TOP_TEST(top_2k_fifo_overflow)
    `CDM_TOP_TEST(top_2k_reset_apb)
    `CDM_TOP_TEST(top_random)
    `CDM_TOP_TEST(top_2k_window_lower)
    `CDM_TOP_TEST(top_2k_flush_status)
    `CDM_TOP_TEST(top_2k_carrier_length)
    `CDM_TOP_TEST(top_2k_stats_retune)
    `CDM_TOP_TEST(top_2k_cover_carrier)
    `CDM_TOP_TEST(top_2k_frame_timeout)
    `CDM_TOP_TEST(top_8k_carrier_step)
    `CDM_TOP_TEST(top_2k_relock_timeout)
    `CDM_TOP_TEST(top_2k_need_frame)
    `CDM_TOP_TEST(top_2k_sensitivity)
    `CDM_TOP_TEST(tb_channel)
    `CDM_TOP_TEST(top_2k_doppler_180)
    `CDM_TOP_TEST(top_8k_doppler_45)
    `CDM_TOP_TEST(top_2k_lorentz_2hz)
    `CDM_TOP_TEST(top_8k_lorentz_2hz)
    `CDM_TOP_TEST(top_8k_sfn_on)
    `CDM_TOP_TEST(top_2k_sfn_on)
    `CDM_TOP_TEST(top_2k_sfn_off)
    `CDM_TOP_TEST(tb_lock_invariant_det)
    `CDM_TOP_TEST(top_2k_doppler_readout_0)
    `CDM_TOP_TEST(top_2k_doppler_readout_45)
    `CDM_TOP_TEST(top_2k_doppler_readout_100)
    `CDM_TOP_TEST(top_2k_doppler_readout_180)
    `CDM_TOP_TEST(top_8k_doppler_readout)
    `CDM_TOP_TEST(top_2k_doppler_static)
    `CDM_TOP_TEST(top_2k_rayleigh_30_hold)
    `CDM_TOP_TEST(top_8k_rayleigh_10_hold)
    `CDM_TOP_TEST(top_2k_detector_moderate)
    `CDM_TOP_TEST(top_2k_detector_fast)
    `CDM_TOP_TEST(top_2k_sfn_first_fade)
    `CDM_TOP_TEST(top_2k_echo_ng_on)
    `CDM_TOP_TEST(top_8k_echo_ng_on)
    `CDM_TOP_TEST(top_2k_pre_echo_on)
    `CDM_TOP_TEST(top_8k_tuner_p100)
    `CDM_TOP_TEST(top_8k_tuner_m100)
    `CDM_TOP_TEST(top_2k_true_mer)
    `CDM_TOP_TEST(top_8k_true_mer)
    `CDM_TOP_TEST(top_2k_true_mer_echo)
    `CDM_TOP_TEST(top_8k_true_mer_echo)
    `CDM_TOP_TEST(top_2k_true_mer_16qam)
    `CDM_TOP_TEST(top_2k_true_mer_qpsk)
    `CDM_TOP_TEST(top_2k_true_carrier_mer)
    `CDM_TOP_TEST(top_2k_acq_echo_050)
    `CDM_TOP_TEST(top_2k_acq_echo_060)
    `CDM_TOP_TEST(top_2k_acq_echo_070)
    `CDM_TOP_TEST(top_2k_acq_echo_080)
    `CDM_TOP_TEST(top_2k_acq_echo_090)
    `CDM_TOP_TEST(top_2k_acq_echo_095)
    `CDM_TOP_TEST(top_2k_acq_echo_460)
    `CDM_TOP_TEST(top_8k_acq_echo_050)
    `CDM_TOP_TEST(top_8k_acq_echo_060)
    `CDM_TOP_TEST(top_8k_acq_echo_070)
    `CDM_TOP_TEST(top_8k_acq_echo_080)
    `CDM_TOP_TEST(top_8k_acq_echo_090)
    `CDM_TOP_TEST(top_8k_acq_echo_095)
    `CDM_TOP_TEST(top_2k_gain_static)
    `CDM_TOP_TEST(top_8k_gain_static_echo)
    `CDM_TOP_TEST(top_2k_64qam_echo_floor)
    `CDM_TOP_TEST(top_8k_64qam_echo_floor)
    `CDM_TOP_TEST(top_8k_budget_held_floor)
    `CDM_TOP_TEST(top_2k_true_mer_echo6)
    `CDM_TOP_TEST(top_8k_ir_drops)
    `CDM_TOP_TEST(top_2k_symbol_removed)
    `CDM_TOP_TEST(top_8k_symbol_removed)
    `CDM_TOP_TEST(top_2k_flat_fade)
    `CDM_TOP_TEST(top_2k_weak_echo_on)
    `CDM_TOP_TEST(top_2k_reading_250_m6)
    `CDM_TOP_TEST(top_2k_reading_250_0)
    `CDM_TOP_TEST(top_2k_reading_250_p6)
    `CDM_TOP_TEST(top_2k_reading_461_m6)
    `CDM_TOP_TEST(top_2k_reading_461_0)
    `CDM_TOP_TEST(top_2k_reading_461_p6)
    `CDM_TOP_TEST(top_2k_reading_512_m6)
    `CDM_TOP_TEST(top_2k_reading_512_0)
    `CDM_TOP_TEST(top_2k_reading_512_p6)
    `CDM_TOP_TEST(top_2k_reading_three)
    `CDM_TOP_TEST(top_2k_signal_loss_64qam)
    `CDM_TOP_TEST(top_2k_agc_top_range)
    `CDM_TOP_TEST(top_2k_reset_one_cycle)
    `CDM_TOP_TEST(top_2k_acq_echo_461_start)
    `CDM_TOP_TEST(top_8k_acq_echo_1843_start_a)
    `CDM_TOP_TEST(top_8k_acq_echo_1843_start_b)
    `CDM_TOP_TEST(top_2k_nyquist_then_static)
    `CDM_TOP_TEST(top_2k_rayleigh_99_moderate)
    `CDM_TOP_TEST(top_2k_image_lock_mer)
    `CDM_TOP_TEST(top_2k_image_lock_mer_b)
    `CDM_TOP_TEST(top_2k_lock_mer_start_246)
    `CDM_TOP_TEST(top_2k_rayleigh_28_fixed)
    `CDM_TOP_TEST(top_8k_image_lock_mer)
    return null;
  endfunction

`undef CDM_TOP_TEST

endpackage
