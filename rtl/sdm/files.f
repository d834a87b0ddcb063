rtl/sdm/cdm_sdm_pkg.sv
rtl/sdm/cdm_sdm_tables.sv
rtl/sdm/cdm_sdm_symbol.sv
rtl/sdm/cdm_sdm_demap.sv
rtl/sdm/cdm_sdm_depuncture.sv
rtl/sdm/cdm_sdm.sv
