rtl/cdm_pkg.sv
-f rtl/ctrl/files.f
dv/tb/cdm_regs_pkg.sv
dv/unit/ctrl_common/ctrl_apb_master.sv
dv/unit/ctrl_common/ctrl_bank_model.sv
dv/unit/ctrl_regs/tb.sv
