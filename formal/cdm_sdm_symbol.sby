[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 270

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS cdm_pkg.sv cdm_fifo.sv cdm_ram_sp.sv cdm_sdm_pkg.sv cdm_sdm_symbol.sv cdm_sdm_symbol_prove.sv --top cdm_sdm_symbol_prove
prep -top cdm_sdm_symbol_prove
flatten
select -assert-max 1 t:$mem_v2
cutpoint t:$mem_v2
opt_clean

[files]
../rtl/cdm_pkg.sv
../rtl/common/cdm_fifo.sv
../rtl/common/cdm_ram_sp.sv
../rtl/sdm/cdm_sdm_pkg.sv
../rtl/sdm/cdm_sdm_symbol.sv
cdm_sdm_symbol_prove.sv
