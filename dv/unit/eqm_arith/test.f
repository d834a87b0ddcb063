rtl/cdm_pkg.sv
rtl/common/cdm_recip.sv
rtl/eqm/cdm_eqm_pkg.sv
rtl/eqm/cdm_eqm_csi.sv
rtl/eqm/cdm_eqm_hold.sv
rtl/eqm/cdm_eqm.sv
dv/unit/eqm_arith/tb.sv
