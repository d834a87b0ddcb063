rtl/trk/cdm_trk_pkg.sv
rtl/trk/cdm_trk_dop_pkg.sv
rtl/trk/cdm_trk_win.sv
rtl/trk/cdm_trk_rot.sv
rtl/trk/cdm_trk_err.sv
rtl/trk/cdm_trk_signal.sv
rtl/trk/cdm_trk_centroid.sv
rtl/trk/cdm_trk_read.sv
rtl/trk/cdm_trk_anchor.sv
rtl/trk/cdm_trk_scan.sv
rtl/trk/cdm_trk_profile.sv
rtl/trk/cdm_trk_loop.sv
rtl/trk/cdm_trk_reacquire.sv
rtl/trk/cdm_trk_dop.sv
rtl/trk/cdm_trk.sv
