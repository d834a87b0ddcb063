rtl/cdm_pkg.sv
rtl/trk/cdm_trk_centroid.sv
rtl/trk/cdm_trk_read.sv
rtl/trk/cdm_trk_anchor.sv
rtl/trk/cdm_trk_scan.sv
rtl/trk/cdm_trk_profile.sv
dv/unit/trk_reading/tb.sv
