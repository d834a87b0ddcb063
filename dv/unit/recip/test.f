rtl/cdm_pkg.sv
rtl/common/cdm_recip_pkg.sv
rtl/common/cdm_recip.sv
dv/unit/recip/tb.sv
