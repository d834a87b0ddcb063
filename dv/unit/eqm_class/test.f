rtl/cdm_pkg.sv
rtl/common/cdm_ram_sp.sv
rtl/common/cdm_ram_1r1w.sv
rtl/common/cdm_recip_pkg.sv
rtl/common/cdm_recip.sv
-f rtl/eqm/files.f
dv/unit/eqm_mer/tb.sv
