rtl/eqm/cdm_eqm_pkg.sv
rtl/eqm/cdm_eqm_log_pkg.sv
rtl/eqm/cdm_eqm_bias_pkg.sv
rtl/eqm/cdm_eqm_csi.sv
rtl/eqm/cdm_eqm_hold.sv
rtl/eqm/cdm_eqm_stamp.sv
rtl/eqm/cdm_eqm_log.sv
rtl/eqm/cdm_eqm_db.sv
rtl/eqm/cdm_eqm_bias.sv
rtl/eqm/cdm_eqm_bank.sv
rtl/eqm/cdm_eqm_class.sv
rtl/eqm/cdm_eqm_mer.sv
rtl/eqm/cdm_eqm_carrier.sv
rtl/eqm/cdm_eqm_capture.sv
rtl/eqm/cdm_eqm.sv
