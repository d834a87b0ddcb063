-f rtl/cdm_demod.f
dv/tb/cdm_regs_pkg.sv
dv/unit/reset_unknown/tb.sv
