rtl/cdm_pkg.sv
rtl/common/cdm_ram_1r1w.sv
rtl/outer/cdm_outer_pkg.sv
rtl/outer/cdm_outer_rs_syn.sv
rtl/outer/cdm_outer_rs_kes.sv
rtl/outer/cdm_outer_rs_chien.sv
dv/unit/rs_decoder/tb.sv
