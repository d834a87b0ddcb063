rtl/cdm_pkg.sv
rtl/ctrl/cdm_ctrl_pkg.sv
rtl/ctrl/cdm_ctrl_apb.sv
dv/unit/formal_apb/tb.sv
