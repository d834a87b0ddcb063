rtl/cdm_pkg.sv
rtl/common/cdm_fifo.sv
rtl/common/cdm_ram_sp.sv
rtl/common/cdm_ram_1r1w.sv
rtl/sdm/cdm_sdm_pkg.sv
rtl/sdm/cdm_sdm_tables.sv
rtl/sdm/cdm_sdm_symbol.sv
rtl/sdm/cdm_sdm_demap.sv
rtl/sdm/cdm_sdm_depuncture.sv
rtl/sdm/cdm_sdm.sv
dv/unit/sdm_stream/tb.sv
