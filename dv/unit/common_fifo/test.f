rtl/cdm_pkg.sv
rtl/common/cdm_fifo.sv
dv/unit/common_fifo/tb.sv
