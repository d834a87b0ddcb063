rtl/cdm_pkg.sv
rtl/common/cdm_ram_sp.sv
rtl/common/cdm_ram_1r1w.sv
rtl/common/cdm_fifo.sv
rtl/common/cdm_cordic.sv
rtl/chest/cdm_chest_pkg.sv
rtl/chest/cdm_chest_coef.sv
rtl/chest/cdm_chest_phase.sv
rtl/chest/cdm_chest_extent.sv
rtl/chest/cdm_chest_turn.sv
rtl/chest/cdm_chest_input.sv
rtl/chest/cdm_chest_freq.sv
rtl/chest/cdm_chest.sv
dv/unit/chest_echo/tb.sv
