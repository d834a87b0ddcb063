rtl/common/cdm_ram_macro_read.sv
rtl/common/cdm_ram_macro_sp.sv
rtl/common/cdm_ram_macro_1r1w.sv
