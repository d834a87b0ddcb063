[tasks]
stream
data

[options]
mode prove
depth 8
timeout 240

[engines]
smtbmc yices

[script]
stream: read_slang -D SYNTHESIS -G CHECK_DATA=0 cdm_pkg.sv cdm_outer_pkg.sv cdm_fifo.sv cdm_ram_1r1w.sv cdm_outer_pfifo.sv cdm_outer_pfifo_prove.sv --top cdm_outer_pfifo_prove
data: read_slang -D SYNTHESIS -G CHECK_DATA=1 cdm_pkg.sv cdm_outer_pkg.sv cdm_fifo.sv cdm_ram_1r1w.sv cdm_outer_pfifo.sv cdm_outer_pfifo_prove.sv --top cdm_outer_pfifo_prove
prep -top cdm_outer_pfifo_prove
flatten
select -assert-count 1 t:$mem_v2 r:SIZE=4096 %i
cutpoint t:$mem_v2 r:SIZE=4096 %i
opt_clean

[files]
../rtl/cdm_pkg.sv
../rtl/outer/cdm_outer_pkg.sv
../rtl/common/cdm_fifo.sv
../rtl/common/cdm_ram_1r1w.sv
../rtl/outer/cdm_outer_pfifo.sv
cdm_outer_pfifo_prove.sv
