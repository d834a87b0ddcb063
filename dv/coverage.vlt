`verilator_config
// =============================================================================
// coverage.vlt : testbench files left out of line coverage
// =============================================================================

// Only rtl/ is measured. Counters in the transmitter, channel and firmware
// models would slow every top-level run for points that are never read.
coverage_off -file "*dv/tb/cdm_tx_pkg.sv"
coverage_off -file "*dv/tb/cdm_chan_pkg.sv"
coverage_off -file "*dv/tb/cdm_fw_pkg.sv"
coverage_off -file "*dv/tb/cdm_env_pkg.sv"
coverage_off -file "*dv/tb/cdm_feature_pkg.sv"
coverage_off -file "*dv/tb/cdm_ts_pkg.sv"
coverage_off -file "*dv/tb/cdm_mon_pkg.sv"
coverage_off -file "*dv/tb/cdm_lock_pkg.sv"
coverage_off -file "*dv/tb/cdm_regs_pkg.sv"
coverage_off -file "*dv/tb/cdm_tb_stream_mon.sv"
coverage_off -file "*dv/tb/cdm_tb_boundary_mon.sv"
coverage_off -file "*dv/tb/cdm_tb_meas_mon.sv"
coverage_off -file "*dv/tb/cdm_tb_lock_mon.sv"
coverage_off -file "*dv/tb/cdm_tb_dump.sv"
coverage_off -file "*dv/tb/cdm_tb_bench.sv"
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/unit/*"
