rtl/cdm_pkg.sv
rtl/common/cdm_ram_1r1w.sv
rtl/common/cdm_recip_pkg.sv
rtl/common/cdm_recip.sv
rtl/trk/cdm_trk_pkg.sv
rtl/trk/cdm_trk_dop_pkg.sv
rtl/trk/cdm_trk_dop.sv
dv/unit/trk_doppler/tb.sv
