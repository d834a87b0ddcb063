rtl/cdm_pkg.sv
rtl/common/cdm_fifo.sv
rtl/common/cdm_ram_1r1w.sv
rtl/common/cdm_cordic.sv
rtl/trk/cdm_trk_win.sv
rtl/trk/cdm_trk_rot.sv
rtl/trk/cdm_trk.sv
dv/unit/trk_rot/tb.sv
