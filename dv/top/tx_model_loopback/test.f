rtl/cdm_pkg.sv
dv/tb/cdm_tx_pkg.sv
dv/tb/cdm_chan_pkg.sv
dv/top/tx_model_loopback/tb.sv
