rtl/cdm_pkg.sv
dv/tb/cdm_tx_pkg.sv
dv/tb/cdm_ts_if.sv
dv/tb/cdm_pin_if.sv
dv/tb/cdm_ts_pkg.sv
dv/tb/cdm_mon_pkg.sv
dv/top/tb_checkers/tb.sv
