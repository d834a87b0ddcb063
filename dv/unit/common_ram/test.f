rtl/cdm_pkg.sv
rtl/common/cdm_ram_sp.sv
rtl/common/cdm_ram_1r1w.sv
dv/unit/common_ram/tb.sv
