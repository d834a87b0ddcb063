rtl/cdm_pkg.sv
rtl/common/cdm_ram_1r1w.sv
rtl/fe/cdm_fe_coef_pkg.sv
rtl/fe/cdm_fe_pkg.sv
rtl/fe/cdm_fe_dc.sv
rtl/fe/cdm_fe_mix.sv
rtl/fe/cdm_fe_halfband.sv
rtl/fe/cdm_fe_farrow.sv
rtl/fe/cdm_fe_chanfilt.sv
rtl/fe/cdm_fe_gain.sv
rtl/fe/cdm_fe_nco.sv
rtl/fe/cdm_fe_agc.sv
rtl/fe/cdm_fe.sv
dv/unit/fe_chain/tb.sv
