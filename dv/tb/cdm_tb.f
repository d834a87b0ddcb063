dv/tb/cdm_regs_pkg.sv
dv/tb/cdm_apb_if.sv
dv/tb/cdm_ts_if.sv
dv/tb/cdm_pin_if.sv
dv/tb/cdm_tx_pkg.sv
dv/tb/cdm_cover_pkg.sv
dv/tb/cdm_chan_pkg.sv
dv/tb/cdm_lock_pkg.sv
dv/tb/cdm_fw_pkg.sv
dv/tb/cdm_ts_pkg.sv
dv/tb/cdm_mon_pkg.sv
dv/tb/cdm_env_pkg.sv
dv/tb/cdm_feature_pkg.sv
dv/tb/cdm_tb_stream_mon.sv
dv/tb/cdm_tb_boundary_mon.sv
dv/tb/cdm_tb_meas_mon.sv
dv/tb/cdm_tb_lock_mon.sv
dv/tb/cdm_tb_cover.sv
dv/tb/cdm_tb_bench.sv
