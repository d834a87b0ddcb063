rtl/ctrl/cdm_ctrl_pkg.sv
rtl/ctrl/cdm_ctrl_apb.sv
rtl/ctrl/cdm_ctrl_regs.sv
rtl/ctrl/cdm_ctrl_pos.sv
rtl/ctrl/cdm_ctrl_lock.sv
rtl/ctrl/cdm_ctrl_irq.sv
rtl/ctrl/cdm_ctrl_stats.sv
rtl/ctrl/cdm_ctrl_gain.sv
rtl/ctrl/cdm_ctrl.sv
