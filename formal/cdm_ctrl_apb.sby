[tasks]
bounded
watchdog
cover
watchdog_cover

[options]
bounded: mode prove
watchdog: mode prove
cover: mode cover
cover: depth 40
watchdog_cover: mode cover
watchdog_cover: depth 70
timeout 270

[engines]
bounded: abc pdr
watchdog: abc pdr
cover: smtbmc yices
watchdog_cover: smtbmc yices

[script]
bounded: read_slang -D SYNTHESIS -G BANK_BOUND=1 cdm_pkg.sv cdm_ctrl_pkg.sv cdm_ctrl_apb.sv cdm_ctrl_apb_prove.sv --top cdm_ctrl_apb_prove
cover: read_slang -D SYNTHESIS -G BANK_BOUND=1 cdm_pkg.sv cdm_ctrl_pkg.sv cdm_ctrl_apb.sv cdm_ctrl_apb_prove.sv --top cdm_ctrl_apb_prove
watchdog: read_slang -D SYNTHESIS -G BANK_BOUND=0 cdm_pkg.sv cdm_ctrl_pkg.sv cdm_ctrl_apb.sv cdm_ctrl_apb_prove.sv --top cdm_ctrl_apb_prove
watchdog_cover: read_slang -D SYNTHESIS -G BANK_BOUND=0 cdm_pkg.sv cdm_ctrl_pkg.sv cdm_ctrl_apb.sv cdm_ctrl_apb_prove.sv --top cdm_ctrl_apb_prove
prep -top cdm_ctrl_apb_prove

[files]
../rtl/cdm_pkg.sv
../rtl/ctrl/cdm_ctrl_pkg.sv
../rtl/ctrl/cdm_ctrl_apb.sv
cdm_ctrl_apb_prove.sv
