rtl/chest/cdm_chest_pkg.sv
rtl/chest/cdm_chest_coef.sv
rtl/chest/cdm_chest_phase.sv
rtl/chest/cdm_chest_extent.sv
rtl/chest/cdm_chest_turn.sv
rtl/chest/cdm_chest_input.sv
rtl/chest/cdm_chest_freq.sv
rtl/chest/cdm_chest.sv
