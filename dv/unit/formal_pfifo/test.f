rtl/cdm_pkg.sv
rtl/outer/cdm_outer_pkg.sv
rtl/common/cdm_fifo.sv
rtl/common/cdm_ram_1r1w.sv
rtl/outer/cdm_outer_pfifo.sv
dv/unit/formal_pfifo/tb.sv
