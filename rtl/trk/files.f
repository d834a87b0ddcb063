rtl/trk/cdm_trk_win.sv
rtl/trk/cdm_trk_rot.sv
rtl/trk/cdm_trk.sv
