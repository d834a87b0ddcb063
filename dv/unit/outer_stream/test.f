rtl/cdm_pkg.sv
rtl/common/cdm_fifo.sv
rtl/common/cdm_ram_1r1w.sv
rtl/outer/cdm_outer_pkg.sv
rtl/outer/cdm_outer_sync.sv
rtl/outer/cdm_outer_forney.sv
rtl/outer/cdm_outer_rs_syn.sv
rtl/outer/cdm_outer_rs_kes.sv
rtl/outer/cdm_outer_rs_chien.sv
rtl/outer/cdm_outer_descr.sv
rtl/outer/cdm_outer_pfifo.sv
rtl/outer/cdm_outer.sv
dv/unit/outer_stream/tb.sv
