rtl/cdm_pkg.sv
rtl/common/cdm_ram_1r1w.sv
rtl/fe/cdm_fe_coef_pkg.sv
rtl/fe/cdm_fe_pkg.sv
rtl/fe/cdm_fe_chanfilt.sv
dv/unit/fe_chanfilt/tb.sv
