rtl/cdm_pkg.sv
rtl/common/cdm_fifo.sv
rtl/common/cdm_ram_1r1w.sv
rtl/common/cdm_cordic.sv
rtl/common/cdm_recip_pkg.sv
rtl/common/cdm_recip.sv
-f rtl/trk/files.f
dv/unit/trk_status/tb.sv
