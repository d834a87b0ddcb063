[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 120

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS cdm_fifo.sv cdm_fifo_prove.sv --top cdm_fifo_prove
prep -top cdm_fifo_prove

[files]
../rtl/common/cdm_fifo.sv
cdm_fifo_prove.sv
