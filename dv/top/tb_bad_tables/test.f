rtl/cdm_pkg.sv
dv/tb/cdm_tx_pkg.sv
dv/top/tb_bad_tables/tb.sv
