rtl/tps/cdm_tps_pkg.sv
rtl/tps/cdm_tps_diff.sv
rtl/tps/cdm_tps_frame.sv
rtl/tps/cdm_tps.sv
