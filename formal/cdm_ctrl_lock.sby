[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 270

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS cdm_pkg.sv cdm_ctrl_pkg.sv cdm_ctrl_lock.sv cdm_ctrl_lock_prove.sv --top cdm_ctrl_lock_prove
prep -top cdm_ctrl_lock_prove

[files]
../rtl/cdm_pkg.sv
../rtl/ctrl/cdm_ctrl_pkg.sv
../rtl/ctrl/cdm_ctrl_lock.sv
cdm_ctrl_lock_prove.sv
