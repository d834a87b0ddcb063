rtl/eqm/cdm_eqm_pkg.sv
rtl/eqm/cdm_eqm_csi.sv
rtl/eqm/cdm_eqm_hold.sv
rtl/eqm/cdm_eqm.sv
