rtl/cdm_pkg.sv
rtl/fe/cdm_fe_coef_pkg.sv
rtl/fe/cdm_fe_pkg.sv
rtl/fe/cdm_fe_nco.sv
dv/unit/fe_nco/tb.sv
