rtl/cdm_pkg.sv
rtl/trk/cdm_trk_signal.sv
dv/unit/trk_signal/tb.sv
