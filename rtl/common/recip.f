rtl/common/cdm_recip_pkg.sv
rtl/common/cdm_recip.sv
