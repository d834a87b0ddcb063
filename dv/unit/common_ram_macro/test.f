+define+CDM_MACROS
rtl/cdm_pkg.sv
-f rtl/macros/models.f
-f rtl/common/ram_macro.f
rtl/common/cdm_ram_sp.sv
rtl/common/cdm_ram_1r1w.sv
dv/unit/common_ram_macro/ram_pair_check.sv
dv/unit/common_ram_macro/tb.sv
