rtl/cdm_pkg.sv
rtl/fe/cdm_fe_coef_pkg.sv
rtl/fe/cdm_fe_pkg.sv
rtl/fe/cdm_fe_gain.sv
rtl/fe/cdm_fe_agc.sv
dv/unit/fe_hold/tb.sv
